# PLACE AND ROUTE OF SHORELINE-PX (unit by unit, outside CI)
# The shared scripts of syn/pnr run with the PX config, nets and macros.
PX_PNR_DIR := $(BUILD)/px/pnr
PX_PNR_WORK := $(abspath $(PX_PNR_DIR))
PX_PNR_UNITS := sl_px_timing sl_px_hit_in sl_px_hit_mem sl_px_bx_table sl_px_trigger sl_px_readout sl_px_slow_ctrl
PX_PNR_MACROS := fakeram7_256x32 fakeram_256x128 fakeram7_64x256
PX_PNR_FLOW = $(MAKE) -j1 -S --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/px/unit_config.mk \
	SL_ROOT=$(CURDIR) WORK_HOME=$(PX_PNR_WORK) NUM_CORES=$(PNR_CORES)

# One unit at a time, as for the autoencoder
PX_PNR_JOBS ?= $(PNR_JOBS)

.PHONY: px-pnr px-pnr-units px-pnr-sizes px-pnr-budget $(addprefix px-pnr-,$(PX_PNR_UNITS))

px-pnr:
	-$(MAKE) -k -j $(PX_PNR_JOBS) px-pnr-units
	python3 syn/pnr/pnr_report.py --work $(PX_PNR_WORK) $(PX_PNR_UNITS)

px-pnr-units: $(addprefix px-pnr-,$(PX_PNR_UNITS))

$(addprefix px-pnr-,$(PX_PNR_UNITS)): px-pnr-%:
	@mkdir -p $(PX_PNR_DIR)
	$(PX_PNR_FLOW) UNIT=$* finish > $(PX_PNR_DIR)/$*.log 2>&1 \
		|| { rm -f $(PX_PNR_WORK)/reports/asap7/$*/base/6_signoff.rpt; tail -20 $(PX_PNR_DIR)/$*.log; exit 1; }

# FULL-SIZE SYNTHESIS AND PORT TIMING
# The clock comes from the block constraints, so that the port budget can be
# measured before syn/px/unit.sdc exists. Units with a reduced layout size are
# then synthesized at that size with the budget.
PX_PNR_FULL := $(PX_PNR_DIR)/full
PX_PNR_REDUCED := sl_px_hit_in

px-pnr-sizes:
	@mkdir -p $(PX_PNR_FULL)
	sed -n '/^set clk_period/p' syn/px/constraint.sdc > $(PX_PNR_FULL)/clock.sdc
	echo 'create_clock -name core_clock -period $$clk_period [get_ports clk_i]' >> $(PX_PNR_FULL)/clock.sdc
	for unit in $(PX_PNR_UNITS) sl_rst_gen; do \
		$(PX_PNR_FLOW) UNIT=$$unit FLOW_VARIANT=full SDC_FILE=$(abspath $(PX_PNR_FULL))/clock.sdc synth \
			> $(PX_PNR_FULL)/synth_$$unit.log 2>&1 || { tail -20 $(PX_PNR_FULL)/synth_$$unit.log; exit 1; }; \
		NETLIST=$(PX_PNR_WORK)/results/asap7/$$unit/full/1_2_yosys.v UNIT=$$unit MACROS="$(PX_PNR_MACROS)" \
			CLOCK_SDC=$(PX_PNR_FULL)/clock.sdc PORTS_FILE=$(PX_PNR_FULL)/$$unit.ports.tsv \
			sta -no_init -no_splash -exit syn/pnr/port_timing.tcl > $(PX_PNR_FULL)/sta_$$unit.log || exit 1; \
	done
	python3 syn/pnr/pnr_report.py --work $(PX_PNR_WORK) --sizes $(PX_PNR_UNITS)
	for unit in $(PX_PNR_REDUCED); do \
		$(PX_PNR_FLOW) UNIT=$$unit synth > $(PX_PNR_DIR)/synth_$$unit.log 2>&1 \
			|| { tail -20 $(PX_PNR_DIR)/synth_$$unit.log; exit 1; }; \
	done
	python3 syn/pnr/pnr_report.py --work $(PX_PNR_WORK) --sizes --variant base $(PX_PNR_REDUCED)

px-pnr-budget:
	python3 syn/pnr/port_budget.py --nets syn/px/nets.py --ports $(PX_PNR_FULL) --sdc syn/px/unit.sdc
