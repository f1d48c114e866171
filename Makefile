BUILDS := large small

# lvt_pkg names a marker field "abort", which only clashes with a C++ library name.
VERILATOR_WAIVERS := -Wno-SYMRSVDWORD

.PHONY: ci lint elab test test-long

ci: lint elab test

lint:
	@status=0; for build in $(BUILDS); do \
	  if verilator --lint-only -Wall $(VERILATOR_WAIVERS) -f rtl/$$build.f \
	       --top-module lvt_top_$$build && \
	     slang -q -f rtl/$$build.f --top lvt_top_$$build; then \
	    echo "lint $$build: ok"; \
	  else \
	    echo "lint $$build: FAIL"; status=1; \
	  fi; \
	done; exit $$status

elab:
	@status=0; for build in $(BUILDS); do \
	  mkdir -p build/elab-$$build; \
	  result=$$(LVT_BUILD=$$build yosys -q -l build/elab-$$build/yosys.log \
	    -c syn/elab.tcl 2>/dev/null) || status=1; \
	  echo "$${result:-elab $$build: FAIL (see build/elab-$$build/yosys.log)}"; \
	done; exit $$status

# Test suites run side by side, each with its own log in build/logs.
SUITES := top:make\ -f\ dv/dv.mk\ test model:bash\ dv/model/test/run.sh xcheck:make\ xcheck \
  $(foreach unit,$(notdir $(wildcard dv/unit/*)),$(unit):bash\ dv/unit/$(unit)/run.sh)

test:
	@mkdir -p build/logs; rm -f build/logs/*.status; \
	for suite in $(SUITES); do \
	  name=$${suite%%:*}; command=$${suite#*:}; \
	  ( $$command > build/logs/$$name.log 2>&1; echo $$? > build/logs/$$name.status ) & \
	done; wait; \
	passed=0; failed=0; \
	for suite in $(SUITES); do \
	  name=$${suite%%:*}; \
	  if [ "$$(cat build/logs/$$name.status 2>/dev/null)" = 0 ]; then \
	    passed=$$((passed + 1)); echo "PASS $$name: $$(tail -n 1 build/logs/$$name.log)"; \
	  else \
	    failed=$$((failed + 1)); echo "FAIL $$name (build/logs/$$name.log)"; tail -n 20 build/logs/$$name.log; \
	  fi; \
	done; \
	echo "suites: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

test-long:
	@$(MAKE) -f dv/dv.mk test-long

include dv/xcheck/xcheck.mk
include dv/mutants/mutants.mk
include syn/syn.mk
