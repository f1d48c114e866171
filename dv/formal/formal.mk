# SymbiYosys proofs of the port properties (dv/formal/proofs.list), two at a time. The
# proofs that fail on the current RTL are in dv/formal/known.list, each with its reason.
FORMAL_JOBS ?= 2

.PHONY: formal formal-known

formal:
	@FORMAL_JOBS=$(FORMAL_JOBS) bash dv/formal/run.sh dv/formal/proofs.list

formal-known:
	@FORMAL_JOBS=$(FORMAL_JOBS) bash dv/formal/run.sh dv/formal/known.list
