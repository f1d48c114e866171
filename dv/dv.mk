# Top-level testbench: make -f dv/dv.mk test (from the repository root)

VERILATOR ?= verilator
JOBS ?= 2
TEST_LIST ?= dv/tests/tests.list
LONG_LIST ?= dv/tests/tests_long.list
RUN_DIR ?= build/tb-runs

TB_SOURCES := dv/model/lvt_model_pkg.sv dv/tb/lvt_tb_if.sv dv/tb/lvt_tb_pkg.sv \
  dv/tests/lvt_tests.sv dv/tb/tb_top.sv
TB_DEPENDS := $(TB_SOURCES) $(wildcard dv/model/*.sv dv/tb/*.svh) dv/tests/lvt_tests_proto.sv $(wildcard rtl/*.sv rtl/*.svh) rtl/large.f rtl/small.f

VFLAGS := --binary --timing --assert --x-assign unique --x-initial unique -j $(JOBS) \
  --timescale 1ns/1ps --top-module tb_top -Wno-fatal -Wno-lint -Wno-style \
  +incdir+dv/model +incdir+dv/tb +incdir+dv/tests +incdir+rtl -o Vtb_top

# Test lines without comments or blank lines, numbered from 1
list_lines = $(shell grep -cv -e '^[[:space:]]*\#' -e '^[[:space:]]*$$' $(1))

.PHONY: test test-long tb-build run-list
.DELETE_ON_ERROR:

build/tb-large/Vtb_top: $(TB_DEPENDS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --Mdir $(@D) -f rtl/large.f $(TB_SOURCES) > $(@D)/build.log 2>&1 \
	  || { tail -30 $(@D)/build.log; exit 1; }

build/tb-small/Vtb_top: $(TB_DEPENDS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) +define+LVT_BUILD_SMALL --Mdir $(@D) -f rtl/small.f $(TB_SOURCES) \
	  > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

tb-build: build/tb-large/Vtb_top build/tb-small/Vtb_top

$(RUN_DIR)/%.result:
	@mkdir -p $(@D)
	@line="$$(grep -v -e '^[[:space:]]*#' -e '^[[:space:]]*$$' $(LIST) | sed -n '$*p')"; \
	set -- $$line; name=$$1; build=$$2; seed=$$3; shift 3; \
	log=$(RUN_DIR)/$$name-$$build-$$seed.log; start=$$(date +%s); \
	if [ -x build/tb-$$build/Vtb_top ] && build/tb-$$build/Vtb_top +TEST=$$name +SEED=$$seed \
	  +verilator+seed+$$seed +verilator+rand+reset+2 "$$@" > $$log 2>&1 \
	  && grep -q "^PASS $$name" $$log; then result=PASS; else result=FAIL; fi; \
	printf '%s %-20s %-6s seed %-5s %4ss  %s\n' $$result $$name $$build $$seed \
	  $$(( $$(date +%s) - start )) $$log; \
	grep -h '^METRIC' $$log > $(RUN_DIR)/$*.metric || true; \
	echo $$result > $@

run-list:
	@rm -rf $(RUN_DIR)/*.result $(RUN_DIR)/*.metric
	@$(MAKE) --no-print-directory -f dv/dv.mk -j $(JOBS) -k LIST=$(LIST) RUN_DIR=$(RUN_DIR) \
	  $(foreach n,$(shell seq 1 $(call list_lines,$(LIST))),$(RUN_DIR)/$(n).result) || true
	@cat $(RUN_DIR)/*.metric 2>/dev/null || true
	@passed=$$(cat $(RUN_DIR)/*.result 2>/dev/null | grep -c PASS); \
	failed=$$(( $(call list_lines,$(LIST)) - passed )); \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

test:
	-@$(MAKE) --no-print-directory -f dv/dv.mk tb-build
	@$(MAKE) --no-print-directory -f dv/dv.mk run-list LIST=$(TEST_LIST) RUN_DIR=$(RUN_DIR)

test-long:
	-@$(MAKE) --no-print-directory -f dv/dv.mk tb-build
	@$(MAKE) --no-print-directory -f dv/dv.mk run-list LIST=$(LONG_LIST) RUN_DIR=$(RUN_DIR)-long
