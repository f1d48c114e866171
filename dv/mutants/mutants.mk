# Mutant jobs for the Makefile: make mutants [MUTANT="m07 m08"], and make ci runs every row

MUTANT ?=
MUTANT_TABLE := dv/mutants/mutants.tsv

# Each row as id:hash, the hash naming the baseline of the row's test. Rows
# of the units with the slowest tests come first.
MUTANT_ROWS := $(shell grep -v '^\#' $(MUTANT_TABLE) | tail -n +2 | \
  while IFS=$$'\t' read -r id unit file line class operator old new test; do \
    case "$$unit" in (decoders) rank=0 ;; (tree) rank=1 ;; (seq) rank=2 ;; (*) rank=3 ;; esac; \
    echo "$$rank $$id:$$(printf '%s' "$$test" | md5sum | cut -c1-8)"; done | sort -s -k1,1n | cut -d' ' -f2)
MUTANT_SELECTED := $(if $(MUTANT),$(filter $(MUTANT:%=%:%),$(MUTANT_ROWS)),$(MUTANT_ROWS))
MUTANT_JOBS := $(foreach row,$(MUTANT_SELECTED),build/mutants/$(firstword $(subst :, ,$(row))).result)

$(foreach row,$(MUTANT_SELECTED),$(eval build/mutants/$(firstword $(subst :, ,$(row))).result: \
  build/mutants/base-$(lastword $(subst :, ,$(row))).result))

build/mutants/base-%.result:
	@$(call timed,bash dv/mutants/run.sh base $* > build/mutants/base-$*.log 2>&1,\
	  build/mutants/base-$*.time)

build/mutants/%.result:
	@$(call timed,bash dv/mutants/run.sh row $* > build/mutants/$*.log 2>&1,\
	  build/mutants/$*.time)
