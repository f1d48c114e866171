# Mutant runs: make -f dv/mutants/mutants.mk mutants [MUTANT=m07]

MUTANT ?=

.PHONY: mutants

mutants:
	bash dv/mutants/run.sh $(MUTANT)
