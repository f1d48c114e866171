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

.PHONY: ci lint elab test test-long mutants mutants-ci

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
	@$(call timed,bash dv/unit/$*/run.sh > $(LOGS)/$*.log 2>&1,$(LOGS)/$*.time); \
	  echo $$? > $@

include dv/dv.mk

# Make starts ready jobs in list order but, once it has passed a job that
# waits for another, comes back to it only after starting the rest of the
# list. The top-level builds and runs therefore run in a make of their own,
# which shares the jobserver, so that each run starts as soon as its build is
# done.
$(LOGS)/top.status:
	+@$(MAKE) --no-print-directory -k $(TB_RESULTS) > $(LOGS)/top-jobs.log 2>&1; \
	  $(MAKE) --no-print-directory list-summary > $(LOGS)/top.log 2>&1; echo $$? > $@

# Suites, longest first
LONG_UNITS := dec tree front seq bitrec
TEST_JOBS := $(LOGS)/top.status \
  $(foreach unit,$(foreach long,$(LONG_UNITS),$(filter $(long),$(UNITS))) \
  $(filter-out $(LONG_UNITS),$(UNITS)) model xcheck,$(LOGS)/$(unit).status)
CHECK_JOBS := $(BUILDS:%=$(LOGS)/lint-%.status) $(BUILDS:%=$(LOGS)/elab-%.status)

report_lint = for build in $(BUILDS); do \
  if [ "$$(cat $(LOGS)/lint-$$build.status 2>/dev/null)" = 0 ]; then echo "lint $$build: ok"; \
  else echo "lint $$build: FAIL"; cat $(LOGS)/lint-$$build.log; status=1; fi; done
report_elab = for build in $(BUILDS); do \
  if [ "$$(cat $(LOGS)/elab-$$build.status 2>/dev/null)" = 0 ]; then cat $(LOGS)/elab-$$build.log; \
  else echo "elab $$build: FAIL (see build/elab-$$build/yosys.log)"; cat $(LOGS)/elab-$$build.log; \
  status=1; fi; done
report_test = passed=0; failed=0; for suite in $(SUITES); do \
  if [ "$$(cat $(LOGS)/$$suite.status 2>/dev/null)" = 0 ]; then \
    passed=$$((passed + 1)); echo "PASS $$suite: $$(tail -n 1 $(LOGS)/$$suite.log)"; \
  else \
    failed=$$((failed + 1)); echo "FAIL $$suite ($(LOGS)/$$suite.log)"; tail -n 20 $(LOGS)/$$suite.log; \
  fi; done; echo "suites: $$passed passed, $$failed failed"; [ $$failed -eq 0 ] || status=1
report_mutants = bash dv/mutants/run.sh report $(MUTANT) || status=1

# Every target below clears its own results, runs its jobs under one jobserver
# and then prints them in a fixed order.
run_jobs = mkdir -p $(LOGS) build/mutants; rm -f $(filter %.status %.result,$(1)) $(TB_RESULTS) \
  $(RUN_DIR)/*.result.line $(RUN_DIR)/*.metric build/mutants/base-*.result; \
  $(MAKE) --no-print-directory -j $(JOBS) -k $(1) > $(LOGS)/jobs.log 2>&1; status=0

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

# In ci each unit's mutant rows start once that unit's own suite has passed.
ci: export MUTANT_GATE := 1
ci:
	@start=$$(date +%s); $(call run_jobs,$(TEST_JOBS) $(CHECK_JOBS) $(MUTANT_JOBS)); \
	$(report_lint); $(report_elab); $(report_test); $(report_mutants); \
	echo "ci: $$(( $$(date +%s) - start )) s with $(JOBS) jobs"; exit $$status

test-long:
	@$(MAKE) -f dv/dv.mk test-long

include dv/xcheck/xcheck.mk
include dv/mutants/mutants.mk
include syn/syn.mk
