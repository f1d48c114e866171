SYN_OUT := build/synth
SYN_RTL := $(wildcard rtl/*.sv rtl/*.svh rtl/*.f)

SYN_TOP_large := lvt_top_large
SYN_LIST_large := rtl/large.f
SYN_PARAMS_large :=

SYN_TOP_small := lvt_top_small
SYN_LIST_small := rtl/small.f
SYN_PARAMS_small :=

SYN_TOP_bitrec := lvt_bitrec
SYN_LIST_bitrec := rtl/large.f
SYN_PARAMS_bitrec := SPC=16 DECISION_LANES=3

SYN_TOP_seq := lvt_seq
SYN_LIST_seq := rtl/large.f
SYN_PARAMS_seq := NUM_SLOTS=4 SPC=16 NUM_STATES=8 NUM_COUNTERS=4 NUM_TIMERS=2 NUM_CONDITIONS=8

SYN_TOP_slot := lvt_slot
SYN_LIST_slot := rtl/large.f
SYN_PARAMS_slot := SPC=16 DECISION_LANES=3

SYN_TOP_tree := lvt_tree
SYN_LIST_tree := rtl/large.f
SYN_PARAMS_tree := SPC=16 NUM_SLOTS=4 NUM_CONDITIONS=8 DECISION_LANES=3

SYN_TOP_front := lvt_front
SYN_LIST_front := rtl/large.f
SYN_PARAMS_front := NUM_CHANNELS=16 SPC=16 NUM_SLOTS=4

SYN_TOP_regs := lvt_regs
SYN_LIST_regs := rtl/large.f
SYN_PARAMS_regs := NUM_CHANNELS=16 SPC=16 NUM_SLOTS=4 NUM_STATES=8 NUM_COUNTERS=4 NUM_TIMERS=2 \
  NUM_CONDITIONS=8 DECISION_LANES=3

SYN_TOP_bist := lvt_bist
SYN_LIST_bist := rtl/large.f
SYN_PARAMS_bist := SPC=16 NUM_SLOTS=4 NUM_STATES=8 NUM_COUNTERS=4 NUM_TIMERS=2 NUM_CONDITIONS=8 \
  DECISION_LANES=3

SYN_UNITS := bitrec seq slot tree front regs bist

.PHONY: synth synth-small synth-unit
.PRECIOUS: $(SYN_OUT)/%/netlist.v

synth: $(SYN_OUT)/large/sta_slow.txt $(SYN_OUT)/large/sta_fast.txt
	python3 syn/report.py $(SYN_OUT)/large

# The small build as a whole, for its cells per unit before layout
synth-small: $(SYN_OUT)/small/sta_slow.txt $(SYN_OUT)/small/sta_fast.txt
	python3 syn/report.py $(SYN_OUT)/small

synth-unit: $(foreach unit,$(SYN_UNITS),$(SYN_OUT)/$(unit)/sta_slow.txt $(SYN_OUT)/$(unit)/sta_fast.txt)
	@status=0; \
	for unit in $(SYN_UNITS); do python3 syn/report.py $(SYN_OUT)/$$unit || status=1; done; \
	exit $$status

# ABC can hang on a long TMPDIR when TERM is unset.
$(SYN_OUT)/%/netlist.v: $(SYN_RTL) syn/synth.tcl
	@mkdir -p $(@D)
	@rm -f $@
	TMPDIR=/tmp LVT_TOP=$(SYN_TOP_$*) LVT_FILELIST=$(SYN_LIST_$*) LVT_PARAMS="$(SYN_PARAMS_$*)" \
	  LVT_WORK=$(@D) yosys -q -l $(@D)/yosys.log -c syn/synth.tcl > $(@D)/yosys.out 2>&1 \
	  || { tail -n 20 $(@D)/yosys.log; exit 1; }

$(SYN_OUT)/%/sta_slow.txt $(SYN_OUT)/%/sta_fast.txt: $(SYN_OUT)/%/netlist.v syn/sta.tcl syn/lvt.sdc
	@for corner in slow fast; do \
	  LVT_TOP=$(SYN_TOP_$*) LVT_WORK=$(@D) LVT_CORNER=$$corner LVT_SDC=syn/lvt.sdc \
	    sta -no_init -exit syn/sta.tcl > $(@D)/sta_$$corner.txt 2>&1 \
	    || { tail -n 5 $(@D)/sta_$$corner.txt; rm -f $(@D)/sta_*.txt; exit 1; }; \
	done
