# PLACE AND ROUTE (unit by unit, outside CI)
# One unit at a time on every core, because detailed routing of a large unit
# takes 7 to 14 GB. The flow's own Makefile is not safe under -j or -k, so it
# is always called with -j1 -S whatever the caller passes.
PNR_DIR := $(BUILD)/pnr
PNR_WORK := $(abspath $(PNR_DIR))
PNR_UNITS := sl_timing sl_weight_store sl_slow_ctrl sl_mac_array sl_link_align sl_unpack_norm sl_frame_builder
PNR_JOBS ?= 1
PNR_CORES ?= $(shell nproc)
PNR_FLOW = $(MAKE) -j1 -S --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	SL_ROOT=$(CURDIR) WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES)

.PHONY: pnr ae-pnr pnr-units pnr-sizes pnr-budget $(addprefix pnr-,$(PNR_UNITS))

# Both blocks, each judged on its own
pnr:
	-$(MAKE) -k -j $(PNR_JOBS) pnr-units px-pnr-units
	status=0; \
	python3 syn/pnr/pnr_report.py --work $(PNR_WORK) $(PNR_UNITS) || status=1; \
	python3 syn/pnr/pnr_report.py --work $(PX_PNR_WORK) $(PX_PNR_UNITS) || status=1; \
	exit $$status

ae-pnr:
	-$(MAKE) -k -j $(PNR_JOBS) pnr-units
	python3 syn/pnr/pnr_report.py --work $(PNR_WORK) $(PNR_UNITS)

pnr-units: $(addprefix pnr-,$(PNR_UNITS))

# A failed run deletes the unit's sign-off report, so that an older one cannot
# pass in the summary.
$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@mkdir -p $(PNR_DIR)
	$(PNR_FLOW) UNIT=$* finish > $(PNR_DIR)/$*.log 2>&1 \
		|| { rm -f $(PNR_WORK)/reports/asap7/$*/base/6_signoff.rpt; tail -20 $(PNR_DIR)/$*.log; exit 1; }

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
