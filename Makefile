BUILDS := large small

# lvt_pkg names a marker field "abort", which only clashes with a C++ library name.
VERILATOR_WAIVERS := -Wno-SYMRSVDWORD

.PHONY: ci lint elab test

ci: lint test elab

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

test:
	@status=0; \
	$(MAKE) -f dv/dv.mk test || status=1; \
	for script in dv/unit/*/run.sh; do bash $$script || status=1; done; \
	exit $$status
