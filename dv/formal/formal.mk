# SymbiYosys proofs of the port properties (dv/formal/proofs.list), two at a time
FORMAL_JOBS ?= 2

.PHONY: formal

formal:
	@FORMAL_JOBS=$(FORMAL_JOBS) bash dv/formal/run.sh dv/formal/proofs.list
