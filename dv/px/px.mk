# SHORELINE-PX
# The pixel hit buffer builds and tests on its own, from rtl/px/sl_px.f.
PX_F := rtl/px/sl_px.f
PX_SIM_F := rtl/macros/px_sim.f
PX_UNITS := $(notdir $(wildcard dv/px/unit/*))

.PHONY: px-lint px-elab px-unit $(addprefix px-unit-,$(PX_UNITS))

px-lint:
	$(VERILATOR) --lint-only -Wall -f $(PX_F) -f $(PX_SIM_F) --top-module sl_px_top
	slang -f $(PX_F) -f $(PX_SIM_F) --top sl_px_top --error-limit 20 -Werror
	@for f in $$(syn/flist.sh $(PX_F)); do \
		verible-verilog-format --verify $$f > /dev/null 2>&1 || { echo "not Verible-formatted: $$f"; exit 1; }; \
	done

px-elab:
	yosys -q -c syn/px/elab.tcl

# UNIT TESTBENCHES
# Each testbench lists its RTL in dv/px/unit/<unit>/files.f and prints "<tb>: PASS".
px-unit: $(addprefix px-unit-,$(PX_UNITS))

$(addprefix px-unit-,$(PX_UNITS)): px-unit-%:
	@mkdir -p $(BUILD)/px/unit/$*
	$(VERILATOR) $(VL_UNIT_FLAGS) -f dv/px/unit/$*/files.f --top-module tb_sl_px_$* \
		-Mdir $(BUILD)/px/unit/$* -o tb > $(BUILD)/px/unit/$*/build.log 2>&1 \
		|| { tail -40 $(BUILD)/px/unit/$*/build.log; exit 1; }
	$(BUILD)/px/unit/$*/tb +verilator+rand+reset+2 +verilator+seed+7 | tee $(BUILD)/px/unit/$*/run.log
	@grep -q "tb_sl_px_$*: PASS" $(BUILD)/px/unit/$*/run.log

include dv/px/top/top.mk
include dv/px/murphi/model.mk
include dv/px/fi/fi.mk
include dv/px/cov/cov.mk
include dv/px/mutants/mutants.mk
include dv/px/formal/formal.mk

.PHONY: px-regs-check
px-regs-check:
	python3 dv/px/sw/check_regs.py

# SYNTHESIS AND SLOW-CORNER TIMING (outside CI, part of `make synth`)
PX_SYN_DIR := $(BUILD)/px/syn
.PHONY: px-synth
px-synth:
	mkdir -p $(PX_SYN_DIR)
	$(MAKE) -j1 -S -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/px/config.mk \
		SL_ROOT=$(CURDIR) WORK_HOME=$(CURDIR)/$(PX_SYN_DIR) NUM_CORES=$(JOBS) synth
	test -f $(PX_SYN_DIR)/results/asap7/shoreline_px/base/1_2_yosys.v
	set -o pipefail; NETLIST=$(PX_SYN_DIR)/results/asap7/shoreline_px/base/1_2_yosys.v SL_ROOT=$(CURDIR) \
		sta -no_init -exit syn/px/sta.tcl 2>&1 | tee $(PX_SYN_DIR)/timing.rpt
	@! grep -q "^Error" $(PX_SYN_DIR)/timing.rpt
	@! grep -q "black box" $(PX_SYN_DIR)/timing.rpt
	@grep -qx "sta-checks: PASS" $(PX_SYN_DIR)/timing.rpt
	$(call tmr_copy_check,$(PX_SYN_DIR)/results/asap7/shoreline_px/base/1_2_yosys.v,$(PX_SYN_DIR)/copies.txt)
	@grep -A1 "Chip area for top module" $(PX_SYN_DIR)/reports/asap7/shoreline_px/base/synth_stat.txt

include syn/px/pnr.mk
include dv/px/gl/gl.mk
