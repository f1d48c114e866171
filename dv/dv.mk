# Top-level testbench: make -f dv/dv.mk test (from the repository root), or included by the Makefile

VERILATOR ?= verilator
TB_JOBS ?= 2
TEST_LIST ?= dv/tests/tests.list
LONG_LIST ?= dv/tests/tests_long.list
RUN_DIR ?= build/tb-runs
LIST ?= $(TEST_LIST)

TB_SOURCES := dv/model/lvt_model_pkg.sv dv/tb/lvt_tb_if.sv dv/tb/lvt_tb_pkg.sv \
  dv/tests/lvt_tests.sv dv/tb/tb_top.sv
TB_SOURCES += $(addprefix dv/formal/,lvt_top_props.sv lvt_seq_props.sv lvt_cmp_props.sv lvt_stamp_props.sv lvt_regs_props.sv lvt_sva_bind.sv)
TB_DEPENDS := $(TB_SOURCES) $(wildcard dv/model/*.sv dv/tb/*.svh) $(wildcard dv/tests/*.sv) $(wildcard rtl/*.sv rtl/*.svh) rtl/large.f rtl/small.f

# The C++ is compiled at -O1 rather than Verilator's -Os. The large build then
# takes about 30% less compile time, and spi_random ran 15% faster.
VFLAGS_PLAIN := --binary --timing --assert --x-assign unique --x-initial unique -j $(TB_JOBS) \
  --timescale 1ns/1ps --top-module tb_top -Wno-fatal -Wno-lint -Wno-style \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
  +incdir+dv/model +incdir+dv/tb +incdir+dv/tests +incdir+rtl -o Vtb_top
VFLAGS := $(VFLAGS_PLAIN)

TB_BINARIES := build/tb-large/Vtb_top build/tb-small/Vtb_top

# COVERAGE
# With COVERAGE=1 the testbench measures the lines and branches of rtl/ and the
# covergroups, and every run leaves its own file in COVERAGE_DIR. Switching
# COVERAGE rebuilds the testbench, because an instrumented binary writes a
# file at every exit.
COVERAGE ?= 0
COVERAGE_DIR ?= build/coverage
ifeq ($(COVERAGE),1)
VFLAGS += --coverage-line --coverage-user dv/coverage/coverage.vlt
endif

# The random runs of thousands of frames take most of the top-level time, and
# coverage doubles it. With COVERAGE=1 they run on a second build of each
# testbench without coverage (build/tb-<build>-plain) and write no coverage
# file, and every other run measures.
PLAIN_NUMBERS := $(if $(filter 1,$(COVERAGE)),$(shell grep -v -e '^[[:space:]]*\#' -e '^[[:space:]]*$$' \
  $(LIST) | awk '/FRAMES=[0-9][0-9][0-9][0-9]/ { print NR }'))

build/tb-%/coverage: FORCE
	@mkdir -p $(@D)
	@echo $(COVERAGE) | cmp -s - $@ || echo $(COVERAGE) > $@

.PHONY: FORCE

# RUN LIST
# Lines without comments or blanks, numbered from 1. The random runs with
# thousands of frames take longest, so their results come first in TB_RESULTS
# and make starts them first.
list_entries = $(shell grep -v -e '^[[:space:]]*\#' -e '^[[:space:]]*$$' $(1) | \
  awk '{ print (/FRAMES=[0-9][0-9][0-9][0-9]/ ? 0 : 1), NR ":" $$2 }' | sort -s -k1,1n | cut -d' ' -f2)
TB_ENTRIES := $(call list_entries,$(LIST))
TB_RESULTS := $(foreach entry,$(TB_ENTRIES),$(RUN_DIR)/$(firstword $(subst :, ,$(entry))).result)
tb_results = $(foreach entry,$(filter %:$(1),$(TB_ENTRIES)),$(RUN_DIR)/$(firstword $(subst :, ,$(entry))).result)
tb_binary = build/tb-$(2)$(if $(filter $(1),$(PLAIN_NUMBERS)),-plain)/Vtb_top
$(foreach entry,$(TB_ENTRIES),$(eval \
  $(RUN_DIR)/$(firstword $(subst :, ,$(entry))).result: \
  $(call tb_binary,$(firstword $(subst :, ,$(entry))),$(lastword $(subst :, ,$(entry))))))

.DELETE_ON_ERROR:

build/tb-large/Vtb_top: $(TB_DEPENDS) build/tb-large/coverage
	@mkdir -p $(@D)
	@$(call timed,$(VERILATOR) $(VFLAGS) --Mdir $(@D) -f rtl/large.f $(TB_SOURCES) \
	  > $(@D)/build.log 2>&1,$(@D)/build.time) || { tail -30 $(@D)/build.log; exit 1; }

build/tb-small/Vtb_top: $(TB_DEPENDS) build/tb-small/coverage
	@mkdir -p $(@D)
	@$(call timed,$(VERILATOR) $(VFLAGS) +define+LVT_BUILD_SMALL --Mdir $(@D) \
	  -f rtl/small.f $(TB_SOURCES) > $(@D)/build.log 2>&1,$(@D)/build.time) \
	  || { tail -30 $(@D)/build.log; exit 1; }

build/tb-large-plain/Vtb_top: $(TB_DEPENDS)
	@mkdir -p $(@D)
	@$(call timed,$(VERILATOR) $(VFLAGS_PLAIN) --Mdir $(@D) -f rtl/large.f $(TB_SOURCES) \
	  > $(@D)/build.log 2>&1,$(@D)/build.time) || { tail -30 $(@D)/build.log; exit 1; }

build/tb-small-plain/Vtb_top: $(TB_DEPENDS)
	@mkdir -p $(@D)
	@$(call timed,$(VERILATOR) $(VFLAGS_PLAIN) +define+LVT_BUILD_SMALL --Mdir $(@D) \
	  -f rtl/small.f $(TB_SOURCES) > $(@D)/build.log 2>&1,$(@D)/build.time) \
	  || { tail -30 $(@D)/build.log; exit 1; }

$(RUN_DIR)/%.result:
	@mkdir -p $(@D)
	@line="$$(grep -v -e '^[[:space:]]*#' -e '^[[:space:]]*$$' $(LIST) | sed -n '$*p')"; \
	set -- $$line; name=$$1; build=$$2; seed=$$3; shift 3; \
	log=$(RUN_DIR)/$$name-$$build-$$seed.log; TIMEFORMAT='%R %U'; cover=; \
	binary=build/tb-$$build$(if $(filter $*,$(PLAIN_NUMBERS)),-plain)/Vtb_top; \
	if [ "$(COVERAGE)" = 1 ] && [ -z "$(filter $*,$(PLAIN_NUMBERS))" ]; then mkdir -p $(COVERAGE_DIR); \
	  cover=top-$$build-$*-$$name-$$seed.dat; echo $$cover >> $(COVERAGE_DIR)/expected.list; \
	  cover=+verilator+coverage+file+$(COVERAGE_DIR)/$$cover; fi; \
	if [ -x $$binary ] && { time $$binary +TEST=$$name +SEED=$$seed \
	  +verilator+seed+$$seed +verilator+rand+reset+2 $$cover "$$@" > $$log 2>&1; } 2> $@.time \
	  && grep -q "^PASS $$name" $$log; then result=PASS; else result=FAIL; fi; \
	printf '%s %-20s %-6s seed %-5s %6ss  %s\n' $$result $$name $$build $$seed \
	  "$$(cut -d' ' -f1 $@.time 2>/dev/null)" $$log > $@.line; \
	grep -h '^METRIC' $$log > $(RUN_DIR)/$*.metric || true; \
	echo $$result > $@

# A random run may be split over several seeds, so the frames of its passing
# runs are added up per test and build.
frame_totals = cat $(RUN_DIR)/*.result.line 2>/dev/null | \
  awk '$$1 == "PASS" && $$2 ~ /_random$$/ { \
    key = $$2 " " $$3; runs[key]++; \
    while ((getline line < $$NF) > 0) if (line ~ /^stimulus: /) { \
      split(line, word, " "); uart[key] += word[2]; spi[key] += word[5] } \
    close($$NF) } \
    END { for (key in runs) printf "frames %s: %d UART, %d SPI in %d passing runs\n", \
      key, uart[key], spi[key], runs[key] }' | sort

# One line per run in list order, the metrics, then the count. A run without a
# result, for example after a failed build, counts as failed.
list-summary:
	@for build in $(BUILDS); do [ -x build/tb-$$build/Vtb_top ] || \
	  echo "build $$build failed (see build/tb-$$build/build.log)"; done
	@total=$(words $(TB_RESULTS)); \
	for number in $$(seq 1 $$total); do \
	  cat $(RUN_DIR)/$$number.result.line 2>/dev/null || echo "FAIL line $$number: no result"; done; \
	cat $(RUN_DIR)/*.metric 2>/dev/null || true; \
	$(frame_totals); \
	passed=$$(cat $(RUN_DIR)/*.result 2>/dev/null | grep -c PASS); \
	echo "$$passed passed, $$(( total - passed )) failed"; [ $$passed -eq $$total ]

.PHONY: list-summary

# STANDALONE
ifeq ($(firstword $(MAKEFILE_LIST)),dv/dv.mk)
BUILDS := large small
SHELL := bash
timed = TIMEFORMAT='%R %U %S'; { time $(1); } 2> $(2)

.PHONY: test test-long tb-build run-list

tb-build: $(TB_BINARIES)

run-list:
	@rm -f $(RUN_DIR)/*.result $(RUN_DIR)/*.result.line $(RUN_DIR)/*.metric
	-@$(MAKE) --no-print-directory -f dv/dv.mk -j $(TB_JOBS) -k LIST=$(LIST) RUN_DIR=$(RUN_DIR) \
	  $(TB_RESULTS)
	@$(MAKE) --no-print-directory -f dv/dv.mk LIST=$(LIST) RUN_DIR=$(RUN_DIR) list-summary

test:
	@$(MAKE) --no-print-directory -f dv/dv.mk run-list LIST=$(TEST_LIST) RUN_DIR=$(RUN_DIR)

test-long:
	@$(MAKE) --no-print-directory -f dv/dv.mk run-list LIST=$(LONG_LIST) RUN_DIR=$(RUN_DIR)-long
endif
