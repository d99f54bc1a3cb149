# Shoreline-AE build and test targets.
SHELL := /bin/bash
export TMPDIR := /tmp

BUILD ?= build
VERILATOR ?= verilator
JOBS ?= 2
UNITS := prim align norm mac store timing frame slow
VL_UNIT_FLAGS := --binary --timing --assert -Wall -Wno-fatal -Wno-DECLFILENAME \
	--x-assign unique --x-initial unique -O2 -j $(JOBS)

.PHONY: all lint elab test unit $(addprefix unit-,$(UNITS)) clean

all: lint elab test

# UNIT TESTBENCHES
# Each testbench lists its RTL in dv/unit/<unit>/files.f and prints "<tb>: PASS".
unit: $(addprefix unit-,$(UNITS))

$(addprefix unit-,$(UNITS)): unit-%:
	@mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) $(VL_UNIT_FLAGS) -f dv/unit/$*/files.f --top-module tb_sl_$* \
		-Mdir $(BUILD)/unit/$* -o tb > $(BUILD)/unit/$*/build.log 2>&1 \
		|| { tail -40 $(BUILD)/unit/$*/build.log; exit 1; }
	$(BUILD)/unit/$*/tb +verilator+rand+reset+2 +verilator+seed+7 | tee $(BUILD)/unit/$*/run.log
	@grep -q "tb_sl_$*: PASS" $(BUILD)/unit/$*/run.log

clean:
	rm -rf $(BUILD)

# LINT AND ELABORATION
RTL_F := rtl/sl.f
SIM_F := rtl/macros/sim.f

lint:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) -f $(SIM_F) --top-module sl_top
	slang -f $(RTL_F) -f $(SIM_F) --top sl_top --error-limit 20 -Werror

elab:
	yosys -q -c syn/elab.tcl

# SYNTHESIS AND SLOW-CORNER TIMING (full size)
SYN_DIR := $(BUILD)/syn
synth:
	mkdir -p $(SYN_DIR)
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
		SL_ROOT=$(CURDIR) WORK_HOME=$(CURDIR)/$(SYN_DIR) NUM_CORES=$(JOBS) synth
	NETLIST=$$(ls $(SYN_DIR)/results/asap7/shoreline/base/1_2_yosys.v) SL_ROOT=$(CURDIR) \
		sta -no_init -exit syn/sta.tcl | tee $(SYN_DIR)/timing.rpt

include dv/top/top.mk
