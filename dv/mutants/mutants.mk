# Mutant jobs for the Makefile: make mutants [MUTANT="m07 m08"], and make ci runs every row

MUTANT ?=
MUTANT_TABLE := dv/mutants/mutants.tsv

# Each row as id:hash:suite, the hash naming the baseline of the row's test and
# the suite being the unit test suite whose testbench the test uses. Rows of
# the units with the slowest tests come first.
MUTANT_ROWS := $(shell grep -v '^\#' $(MUTANT_TABLE) | tail -n +2 | \
  while IFS=$$'\t' read -r id unit file line class operator old new test; do \
    case "$$unit" in (decoders) rank=0 ;; (tree) rank=1 ;; (seq) rank=2 ;; (*) rank=3 ;; esac; \
    suite=$$(printf '%s' "$$test" | sed -nE 's,.*dv/mutants/unit\.sh ([a-z]+) .*,\1,p; s,.*dv/unit/([a-z]+)/run\.sh.*,\1,p'); \
    echo "$$rank $$id:$$(printf '%s' "$$test" | md5sum | cut -c1-8):$${suite:-top}"; done | \
  sort -s -k1,1n | cut -d' ' -f2)
MUTANT_SELECTED := $(if $(MUTANT),$(filter $(MUTANT:%=%:%),$(MUTANT_ROWS)),$(MUTANT_ROWS))
mutant_field = $(word $(1),$(subst :, ,$(2)))
MUTANT_JOBS := $(foreach row,$(MUTANT_SELECTED),build/mutants/$(call mutant_field,1,$(row)).result)

$(foreach row,$(MUTANT_SELECTED),$(eval build/mutants/$(call mutant_field,1,$(row)).result: \
  build/mutants/base-$(call mutant_field,2,$(row)).result)\
  $(eval MUTANT_SUITE_$(call mutant_field,1,$(row)) := $(call mutant_field,3,$(row)))\
  $(eval MUTANT_SUITE_$(call mutant_field,2,$(row)) := $(call mutant_field,3,$(row))))

# In make ci a row and its baseline wait for the unit suite of the row's
# testbench, and neither runs when that suite fails.
ifeq ($(MUTANT_GATE),1)
$(foreach row,$(MUTANT_SELECTED),\
  $(eval build/mutants/base-$(call mutant_field,2,$(row)).result: \
    $(LOGS)/$(call mutant_field,3,$(row)).status))
endif
MUTANT_SUITES := $(sort $(foreach row,$(MUTANT_SELECTED),$(LOGS)/$(call mutant_field,3,$(row)).status))
mutant_gate = [ "$(MUTANT_GATE)" != 1 ] || [ "$$(cat $(LOGS)/$(MUTANT_SUITE_$(1)).status 2>/dev/null)" = 0 ]

build/mutants/base-%.result:
	@if $(call mutant_gate,$*); then \
	  $(call timed,bash dv/mutants/run.sh base $* > build/mutants/base-$*.log 2>&1,\
	  build/mutants/base-$*.time); \
	else echo fail > $@; echo "baseline not run: $(MUTANT_SUITE_$*) tests fail" > build/mutants/base-$*.log; fi

build/mutants/%.result:
	@$(call timed,bash dv/mutants/run.sh row $* > build/mutants/$*.log 2>&1,\
	  build/mutants/$*.time)
