BUILDS := large small
SHELL := bash

# One job budget for every check, sized from the cores this process may use
JOBS ?= $(shell nproc)
LOGS := build/logs

# lvt_pkg names a marker field "abort", which only clashes with a C++ library name.
VERILATOR_WAIVERS := -Wno-SYMRSVDWORD

# Verilator builds in every suite and mutant copy share one compiler cache, so
# a copy recompiles only the files that its change touches.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR := $(CURDIR)/build/ccache
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_NOHASHDIR := true
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_MAXSIZE := 4G
endif

.PHONY: ci lint elab test test-long mutants mutants-ci coverage

# JOB TIMES
# timed runs a job and writes its wall, user and system seconds to $(2). Every
# job holds one jobserver slot, although a unit script may keep two processes
# busy. The job does not see the jobserver, because Verilator and the make it
# starts would join it and take slots of their own.
define timed
unset MAKEFLAGS MFLAGS; TIMEFORMAT='%R %U %S'; { time $(1); } 2> $(2)
endef

# SUITES
# Each job leaves NAME.status and NAME.log in build/logs. Jobs are listed
# longest first, because make starts them in that order.
UNITS := $(notdir $(wildcard dv/unit/*))
SUITES := top $(UNITS) model xcheck

$(LOGS)/lint-%.status:
	@$(call timed,{ verilator --lint-only -Wall $(VERILATOR_WAIVERS) -f rtl/$*.f \
	  --top-module lvt_top_$* && slang -q -f rtl/$*.f --top lvt_top_$*; } > $(LOGS)/lint-$*.log 2>&1,$(LOGS)/lint-$*.time); \
	  echo $$? > $@

$(LOGS)/elab-%.status:
	@mkdir -p build/elab-$*
	@$(call timed,LVT_BUILD=$* yosys -q -l build/elab-$*/yosys.log -c syn/elab.tcl \
	  > $(LOGS)/elab-$*.log 2>&1,$(LOGS)/elab-$*.time); echo $$? > $@

$(LOGS)/model.status:
	@$(call timed,bash dv/model/test/run.sh > $(LOGS)/model.log 2>&1,$(LOGS)/model.time); \
	  echo $$? > $@

$(LOGS)/xcheck.status:
	@$(call timed,$(MAKE) --no-print-directory xcheck > $(LOGS)/xcheck.log 2>&1,$(LOGS)/xcheck.time); \
	  echo $$? > $@

$(LOGS)/%.status:
	@$(call timed,$(unit_coverage) bash dv/unit/$*/run.sh > $(LOGS)/$*.log 2>&1,$(LOGS)/$*.time); \
	  echo $$? > $@

include dv/dv.mk

# COVERAGE
# With COVERAGE=1 every unit and top-level run of the test jobs writes its own
# coverage file, and the report merges them. Mutant copies must never measure,
# so COVERAGE stays out of the environment of the jobs.
unexport COVERAGE
unit_coverage = $(if $(filter 1,$(COVERAGE)),LVT_COVERAGE=$(CURDIR)/$(COVERAGE_DIR))
COVERAGE_SUITES := $(BUILDS:%=top-%) $(UNITS)
report_coverage = python3 dv/coverage/report.py $(COVERAGE_DIR) --suites "$(COVERAGE_SUITES)" \
  > $(LOGS)/coverage.log 2>&1 || status=1; cat $(LOGS)/coverage.log

# Make starts ready jobs in list order but, once it has passed a job that
# waits for another, comes back to it only after starting the rest of the
# list. Each build therefore has a make of its own, which shares the
# jobserver, builds its testbench and only then starts its runs, longest
# first. The summary waits for both.
$(LOGS)/top-%.status:
	+@$(MAKE) --no-print-directory build/tb-$*/Vtb_top > $(LOGS)/top-$*-jobs.log 2>&1 \
	  && $(MAKE) --no-print-directory -k $(call tb_results,$*) >> $(LOGS)/top-$*-jobs.log 2>&1; \
	  echo $$? > $@

$(LOGS)/top.status: $(BUILDS:%=$(LOGS)/top-%.status)
	@$(MAKE) --no-print-directory list-summary > $(LOGS)/top.log 2>&1; echo $$? > $@

# Suites, longest first
LONG_UNITS := bitrec seq dec tree front
TEST_JOBS := $(BUILDS:%=$(LOGS)/top-%.status) $(LOGS)/top.status \
  $(foreach unit,$(foreach long,$(LONG_UNITS),$(filter $(long),$(UNITS))) \
  $(filter-out $(LONG_UNITS),$(UNITS)) model xcheck,$(LOGS)/$(unit).status)
CHECK_JOBS := $(BUILDS:%=$(LOGS)/lint-%.status) $(BUILDS:%=$(LOGS)/elab-%.status) $(LOGS)/formal.status

# The proofs run one at a time inside ci, on one job slot
$(LOGS)/formal.status:
	@$(call timed,FORMAL_JOBS=1 bash dv/formal/run.sh dv/formal/proofs.list > $(LOGS)/formal.log 2>&1,$(LOGS)/formal.time); \
	  echo $$? > $@

report_lint = for build in $(BUILDS); do \
  if [ "$$(cat $(LOGS)/lint-$$build.status 2>/dev/null)" = 0 ]; then echo "lint $$build: ok"; \
  else echo "lint $$build: FAIL"; cat $(LOGS)/lint-$$build.log; status=1; fi; done
report_elab = for build in $(BUILDS); do \
  if [ "$$(cat $(LOGS)/elab-$$build.status 2>/dev/null)" = 0 ]; then cat $(LOGS)/elab-$$build.log; \
  else echo "elab $$build: FAIL (see build/elab-$$build/yosys.log)"; cat $(LOGS)/elab-$$build.log; \
  status=1; fi; done
report_formal = cat $(LOGS)/formal.log; [ "$$(cat $(LOGS)/formal.status 2>/dev/null)" = 0 ] || status=1
report_test = passed=0; failed=0; for suite in $(SUITES); do \
  if [ "$$(cat $(LOGS)/$$suite.status 2>/dev/null)" = 0 ]; then \
    passed=$$((passed + 1)); echo "PASS $$suite: $$(tail -n 1 $(LOGS)/$$suite.log)"; \
  else \
    failed=$$((failed + 1)); echo "FAIL $$suite ($(LOGS)/$$suite.log)"; tail -n 20 $(LOGS)/$$suite.log; \
  fi; done; echo "suites: $$passed passed, $$failed failed"; [ $$failed -eq 0 ] || status=1
report_mutants = bash dv/mutants/run.sh report $(MUTANT) || status=1

# User and system seconds of every finished child, from the shell's times
cpu_seconds = awk 'NR == 2 { for (i = 1; i <= 2; i++) { split($$i, part, /[ms]/); \
  total += part[1] * 60 + part[2] } printf "%d", total }'

# Every target below clears its own results, runs its jobs under one jobserver
# and then prints them in a fixed order.
run_jobs = mkdir -p $(LOGS) build/mutants; rm -f $(filter %.status %.result,$(1)) $(TB_RESULTS) \
  $(RUN_DIR)/*.result.line $(RUN_DIR)/*.metric build/mutants/base-*.result; \
  $(MAKE) --no-print-directory -j $(JOBS) -k COVERAGE=$(COVERAGE) $(1) > $(LOGS)/jobs.log 2>&1; status=0

lint:
	@$(call run_jobs,$(BUILDS:%=$(LOGS)/lint-%.status)); $(report_lint); exit $$status

elab:
	@$(call run_jobs,$(BUILDS:%=$(LOGS)/elab-%.status)); $(report_elab); exit $$status

test:
	@$(call run_jobs,$(TEST_JOBS)); $(report_test); exit $$status

mutants:
	@$(call run_jobs,$(MUTANT_JOBS)); $(report_mutants); exit $$status

# The mutant share of ci alone, with the unit suites that its rows wait for
mutants-ci: export MUTANT_GATE := 1
mutants-ci:
	@$(call run_jobs,$(MUTANT_SUITES) $(MUTANT_JOBS)); $(report_mutants); exit $$status

# The test suites run once, with coverage on
coverage: COVERAGE := 1
coverage:
	@rm -rf $(COVERAGE_DIR); $(call run_jobs,$(TEST_JOBS)); $(report_test); $(report_coverage); exit $$status

# In ci each unit's mutant rows start once that unit's own suite has passed.
ci: export MUTANT_GATE := 1
ci: COVERAGE := 1
ci:
	@start=$$(date +%s); rm -rf $(COVERAGE_DIR); $(call run_jobs,$(TEST_JOBS) $(CHECK_JOBS) $(MUTANT_JOBS)); \
	$(report_lint); $(report_elab); $(report_formal); $(report_test); $(report_coverage); $(report_mutants); \
	times > $(LOGS)/ci.cpu; \
	echo "ci: $$(( $$(date +%s) - start )) s with $(JOBS) jobs, $$($(cpu_seconds) $(LOGS)/ci.cpu) s of CPU," \
	  "load average $$(cut -d' ' -f1 /proc/loadavg) at the end"; exit $$status

test-long:
	@$(MAKE) -f dv/dv.mk test-long

include dv/xcheck/xcheck.mk
include dv/mutants/mutants.mk
include syn/syn.mk
include dv/formal/formal.mk
include syn/pnr.mk

# SELF-TEST FAULT COVERAGE
# kyupy 0.0.6 needs Python 3.12 or newer, which need not be the python3 first on
# PATH. The run takes hours and stays out of ci.
BIST_COV := build/bist_coverage
BIST_PYTHON ?= $(firstword $(foreach version,3.14 3.13 3.12,$(shell python$(version) --version >/dev/null 2>&1 && echo python$(version))))
BIST_COV_JOBS ?= 6
BIST_COV_ARGS ?=

.PHONY: bist-coverage

$(BIST_COV)/venv/ready:
	@rm -rf $(BIST_COV)/venv
	$(BIST_PYTHON) -m venv $(BIST_COV)/venv
	$(BIST_COV)/venv/bin/pip install -q kyupy==0.0.6 numba
	@touch $@

$(BIST_COV)/netlist.v: $(SYN_RTL) dv/bist_coverage/netlist.tcl dv/bist_coverage/lvt_cov_tree_seq.sv
	@mkdir -p $(@D)
	@rm -f $@
	TMPDIR=/tmp LVT_WORK=$(@D) yosys -q -l $(@D)/yosys.log -c dv/bist_coverage/netlist.tcl \
	  > $(@D)/yosys.out 2>&1 || { tail -n 20 $(@D)/yosys.log; exit 1; }

# RTL session of the reset length and seed, with the tree and sequencer inputs per word
$(BIST_COV)/stream_rtl.txt: $(SYN_RTL) dv/bist_coverage/tb_stream.sv
	@mkdir -p $(@D)
	verilator --binary --timing -O1 -Wno-fatal $(VERILATOR_WAIVERS) -j 2 --top-module tb_stream \
	  -f rtl/large.f dv/bist_coverage/tb_stream.sv -Mdir $(@D)/tb > $(@D)/tb-build.log 2>&1 \
	  || { tail -n 20 $(@D)/tb-build.log; exit 1; }
	$(@D)/tb/Vtb_stream +out=$@.part > $(@D)/tb-run.log 2>&1 && mv $@.part $@

bist-coverage: $(BIST_COV)/venv/ready $(BIST_COV)/netlist.v $(BIST_COV)/stream_rtl.txt
	set -o pipefail; NUMBA_NUM_THREADS=1 NUMBA_CACHE_DIR=$(BIST_COV)/numba PYTHONPYCACHEPREFIX=$(BIST_COV)/pycache \
	  $(BIST_COV)/venv/bin/python dv/bist_coverage/faultsim.py $(BIST_COV)/netlist.v \
	  --stream $(BIST_COV)/stream_rtl.txt --jobs $(BIST_COV_JOBS) \
	  --undetected $(BIST_COV)/undetected.tsv $(BIST_COV_ARGS) 2>&1 | tee $(BIST_COV)/coverage.log
