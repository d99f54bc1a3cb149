# Shoreline-AE build and test targets.
SHELL := /bin/bash
export TMPDIR := /tmp

BUILD ?= build
VERILATOR ?= verilator
JOBS ?= $(shell nproc)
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
