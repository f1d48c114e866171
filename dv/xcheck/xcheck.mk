# sigrok-cli cross-check of the model: make xcheck (from the repository root)

XCHECK_DIR := build/xcheck
XCHECK_SEED ?= 1
XCHECK_UART_CASES ?= 40
XCHECK_SPI_CASES ?= 40
XCHECK_I2C_CASES ?= 40
XCHECK_CAN_CASES ?= 40
XCHECK_LIN_CASES ?= 40
XCHECK_FRAMES ?= 8

XCHECK_SOURCES := rtl/lvt_pkg.sv dv/model/lvt_model_pkg.sv dv/xcheck/lvt_xcheck.sv
XCHECK_DEPENDS := $(XCHECK_SOURCES) $(wildcard dv/model/*.sv)

# Width warnings are expected in class code that mixes int and bit fields.
XCHECK_VFLAGS := --binary --timing -j 2 -Wno-fatal -Wno-WIDTH -Wno-SYMRSVDWORD \
  --x-assign unique --x-initial unique +incdir+dv/model --top-module lvt_xcheck

.PHONY: xcheck

$(XCHECK_DIR)/obj/lvt_xcheck: $(XCHECK_DEPENDS)
	@mkdir -p $(@D)
	@verilator $(XCHECK_VFLAGS) --Mdir $(@D) -o lvt_xcheck $(XCHECK_SOURCES) \
	  > $(XCHECK_DIR)/build.log 2>&1 || { tail -30 $(XCHECK_DIR)/build.log; exit 1; }

xcheck:
	@command -v sigrok-cli > /dev/null || { echo "sigrok-cli missing"; echo "0 passed, 1 failed"; exit 1; }
	@$(MAKE) --no-print-directory -f dv/xcheck/xcheck.mk $(XCHECK_DIR)/obj/lvt_xcheck \
	  || { echo "0 passed, 1 failed"; exit 1; }
	@rm -rf $(XCHECK_DIR)/cases
	@mkdir -p $(XCHECK_DIR)/cases
	@$(XCHECK_DIR)/obj/lvt_xcheck +OUT=$(XCHECK_DIR)/cases +SEED=$(XCHECK_SEED) \
	  +UART_CASES=$(XCHECK_UART_CASES) +SPI_CASES=$(XCHECK_SPI_CASES) \
	  +I2C_CASES=$(XCHECK_I2C_CASES) +CAN_CASES=$(XCHECK_CAN_CASES) +LIN_CASES=$(XCHECK_LIN_CASES) +FRAMES=$(XCHECK_FRAMES) \
	  +verilator+seed+$(XCHECK_SEED) +verilator+rand+reset+2 > $(XCHECK_DIR)/generate.log 2>&1 \
	  || { cat $(XCHECK_DIR)/generate.log; echo "0 passed, 1 failed"; exit 1; }
	@python3 dv/xcheck/xcheck.py $(XCHECK_DIR)/cases
