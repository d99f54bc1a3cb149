# Proofs of Shoreline-PX: one target per proof, and the harness assertions in simulation.
PX_FORMAL_BUILD := $(BUILD)/px/formal
PX_FORMAL_PROOFS := lane-pointers:sl_px_lane.sby:pointers lane-record:sl_px_lane.sby:record \
	lane-data:sl_px_lane.sby:data lane-counts:sl_px_lane.sby:counts \
	queue:sl_px_queue.sby trigger-count:sl_px_trigger.sby:count \
	trigger-free:sl_px_trigger.sby:free \
	trigger-skip-head:sl_px_trigger.sby:skip_head strobe:sl_px_strobe.sby
PX_FORMAL_NAMES := $(foreach proof,$(PX_FORMAL_PROOFS),$(firstword $(subst :, ,$(proof))))
# The simulation file list names its files relative to itself (-F).
PX_FORMAL_SIM_F := dv/px/formal/sim.f

.PHONY: px-formal px-formal-sim px-formal-faults $(addprefix px-formal-,$(PX_FORMAL_NAMES))

px-formal: $(addprefix px-formal-,$(PX_FORMAL_NAMES)) px-formal-sim

# sby exits non-zero on a failed, undecided or timed-out proof, and on a
# cover statement left unreached.
$(addprefix px-formal-,$(PX_FORMAL_NAMES)): px-formal-%:
	@mkdir -p $(PX_FORMAL_BUILD)
	cd dv/px/formal && TMPDIR=/tmp sby -f -d $(abspath $(PX_FORMAL_BUILD))/$* \
		$(wordlist 2,3,$(subst :, ,$(filter $*:%,$(PX_FORMAL_PROOFS))))

px-formal-sim:
	@mkdir -p $(PX_FORMAL_BUILD)/sim
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 -j 2 \
		-F $(PX_FORMAL_SIM_F) --top-module tb_sl_px_formal -Mdir $(PX_FORMAL_BUILD)/sim -o tb \
		> $(PX_FORMAL_BUILD)/sim/build.log 2>&1 || { tail -40 $(PX_FORMAL_BUILD)/sim/build.log; exit 1; }
	$(PX_FORMAL_BUILD)/sim/tb +verilator+rand+reset+2 +verilator+seed+7 | tee $(PX_FORMAL_BUILD)/sim/run.log
	@grep -q "tb_sl_px_formal: PASS" $(PX_FORMAL_BUILD)/sim/run.log

# Each planted fault of faults.tsv goes into a copy of the RTL, and its proof
# must fail there with a counterexample.
px-formal-faults:
	python3 dv/px/formal/plant.py --faults dv/px/formal/faults.tsv --out $(PX_FORMAL_BUILD)/faults
