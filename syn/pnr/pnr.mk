# PLACE AND ROUTE (unit by unit, outside CI)
PNR_DIR := $(BUILD)/pnr
PNR_WORK := $(abspath $(PNR_DIR))
PNR_UNITS := sl_timing sl_weight_store sl_slow_ctrl sl_mac_array sl_link_align sl_unpack_norm sl_frame_builder
PNR_JOBS ?= 2
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	SL_ROOT=$(CURDIR) WORK_HOME=$(PNR_WORK) NUM_CORES=$(JOBS)

.PHONY: pnr pnr-units pnr-sizes pnr-budget $(addprefix pnr-,$(PNR_UNITS))

pnr:
	-$(MAKE) -k -j $(PNR_JOBS) pnr-units
	python3 syn/pnr/pnr_report.py --work $(PNR_WORK) $(PNR_UNITS)

pnr-units: $(addprefix pnr-,$(PNR_UNITS))

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@mkdir -p $(PNR_DIR)
	$(PNR_FLOW) UNIT=$* finish > $(PNR_DIR)/$*.log 2>&1 || { tail -20 $(PNR_DIR)/$*.log; exit 1; }

# FULL-SIZE SYNTHESIS AND PORT TIMING
# Synthesis with -noabc does not use the port delays, so these runs take only
# the clock lines of unit.sdc, and the port budget can be derived from them.
PNR_FULL := $(PNR_DIR)/full
PNR_MEASURED := $(PNR_UNITS) sl_rst_gen
PNR_MACROS := fakeram_256x64 fakeram_512x8

pnr-sizes:
	@mkdir -p $(PNR_FULL)
	sed -n '/^set clk_period/p;/^create_clock/p' syn/pnr/unit.sdc > $(PNR_FULL)/clock.sdc
	for unit in $(PNR_MEASURED); do \
		$(PNR_FLOW) UNIT=$$unit FLOW_VARIANT=full SDC_FILE=$(abspath $(PNR_FULL))/clock.sdc synth \
			> $(PNR_FULL)/synth_$$unit.log 2>&1 || { tail -20 $(PNR_FULL)/synth_$$unit.log; exit 1; }; \
		NETLIST=$(PNR_WORK)/results/asap7/$$unit/full/1_2_yosys.v UNIT=$$unit MACROS="$(PNR_MACROS)" \
			CLOCK_SDC=$(PNR_FULL)/clock.sdc PORTS_FILE=$(PNR_FULL)/$$unit.ports.tsv \
			sta -no_init -no_splash -exit syn/pnr/port_timing.tcl > $(PNR_FULL)/sta_$$unit.log || exit 1; \
	done
	python3 syn/pnr/pnr_report.py --work $(PNR_WORK) --sizes $(PNR_UNITS)

pnr-budget:
	python3 syn/pnr/port_budget.py --nets syn/pnr/nets.py --ports $(PNR_FULL) --sdc syn/pnr/unit.sdc
