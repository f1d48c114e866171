# LAYOUT
# Each unit runs the stock flow from syn/config.mk and syn/pnr.sdc in its own work
# folder. PNR_JOBS flows run at once with PNR_CORES threads each. The slot is over the
# cell limit of one run, so its bit recovery sub-modules and decoders are laid out in
# its place. The control blocks of the top, the slot and bit recovery hold every cell
# of those three levels, so the units below cover the whole small build. The longest
# runs come first, so that the last jobs are short ones.
PNR_OUT := build/pnr
PNR_SLOT_PARTS := bitrec_nco bitrec_cand bitrec_time bitrec_line bitrec_wide dec_async \
  dec_sync fe_reg bitrec_spi bitrec_i2c bitrec_ctrl slot_ctrl
PNR_UNITS ?= tree regs $(firstword $(PNR_SLOT_PARTS)) front seq bist top_ctrl stamp \
  $(wordlist 2,$(words $(PNR_SLOT_PARTS)),$(PNR_SLOT_PARTS))
# Two threads per flow, and as many flows as that fills the machine's cores.
PNR_CORES ?= 2
PNR_JOBS ?= $(shell n=$$(nproc); echo $$(( n >= 4 ? n / 2 : 1 )))
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk PNR_ROOT=$(CURDIR) PNR_UNIT=$(1) \
  WORK_HOME=$(CURDIR)/$(PNR_OUT)/$(1) NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-report
.PRECIOUS: $(PNR_OUT)/%/flow.status

pnr:
	@$(MAKE) --no-print-directory -j $(PNR_JOBS) -k $(PNR_UNITS:%=$(PNR_OUT)/%/flow.status); \
	  python3 syn/pnr_report.py $(PNR_OUT) $(PNR_UNITS)

pnr-report:
	@python3 syn/pnr_report.py $(PNR_OUT) $(PNR_UNITS)

pnr-%:
	@$(MAKE) --no-print-directory $(PNR_OUT)/$*/flow.status; python3 syn/pnr_report.py $(PNR_OUT) $*

# The flow's own make decides which of its steps are out of date. The wall time and the
# commit of the sources go beside the log, and a failed run leaves no status, so the next
# call runs it again.
$(PNR_OUT)/%/flow.status: $(SYN_RTL) syn/config.mk syn/pnr.sdc syn/pnr_corners.tcl syn/pnr_fastroute.tcl \
  syn/pnr_hold.tcl
	@mkdir -p $(@D)
	@rm -f $@
	@commit=$$(git rev-parse --short HEAD 2>/dev/null || echo unknown); \
	  git diff --quiet HEAD -- rtl syn 2>/dev/null || commit="$$commit+changes"; \
	  echo $$commit > $(@D)/flow.commit
	@unset MAKEFLAGS MFLAGS; start=$$(date +%s); \
	  TMPDIR=/tmp $(call PNR_FLOW,$*) finish > $(@D)/flow.log 2>&1; status=$$?; \
	  echo $$(( $$(date +%s) - start )) > $(@D)/flow.seconds; \
	  if [ $$status -eq 0 ]; then echo 0 > $@; else tail -n 20 $(@D)/flow.log; exit $$status; fi

# NETLIST SIMULATION
# The whole small top from the flow's own synthesis, in Icarus, from unknown state. Timing
# checks are off because the netlist has no delays.
GLS_OUT := build/gls
GLS_NETLIST := $(PNR_OUT)/small/results/ihp-sg13g2/small/base/1_2_yosys.v
GLS_CELLS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog

.PHONY: gls

$(GLS_NETLIST): $(SYN_RTL) syn/config.mk syn/pnr.sdc
	@mkdir -p $(PNR_OUT)/small
	@unset MAKEFLAGS MFLAGS; TMPDIR=/tmp $(call PNR_FLOW,small) synth > $(PNR_OUT)/small/synth.log 2>&1 \
	  || { tail -n 20 $(PNR_OUT)/small/synth.log; exit 1; }

gls: $(GLS_NETLIST) dv/gls/tb_gls.sv
	@mkdir -p $(GLS_OUT)
	iverilog -g2012 -gno-specify -o $(GLS_OUT)/tb_gls.vvp -s tb_gls dv/gls/tb_gls.sv $(GLS_NETLIST) \
	  $(GLS_CELLS)/sg13g2_stdcell.v $(GLS_CELLS)/sg13g2_udp.v > $(GLS_OUT)/build.log 2>&1 \
	  || { tail -n 20 $(GLS_OUT)/build.log; exit 1; }
	@timeout 3600 vvp -n $(GLS_OUT)/tb_gls.vvp > $(GLS_OUT)/run.log 2>&1; status=$$?; tail -n 12 $(GLS_OUT)/run.log; \
	  [ $$status -eq 0 ] && tail -n 2 $(GLS_OUT)/run.log | grep -q '^PASS' \
	  || { echo "first error:"; grep -m 1 '^ERROR' $(GLS_OUT)/run.log; exit 1; }
