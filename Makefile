# Shoreline-AE build and test targets.
SHELL := /bin/bash
export TMPDIR := /tmp

BUILD ?= build
FLOW_HOME ?= /opt/orfs/flow
export FLOW_HOME
VERILATOR ?= verilator
JOBS ?= 2
UNITS := prim align norm mac store timing frame slow
VL_UNIT_FLAGS := --binary --timing --assert -Wall -Wno-fatal -Wno-DECLFILENAME \
	--x-assign unique --x-initial unique -O2 -j $(JOBS)

.PHONY: all ci lint elab test unit $(addprefix unit-,$(UNITS)) encoder-check regs-check gen-check \
	formal synth ae-synth mutants mutants-draw mutants-redraw clean

all: ci

# CONTINUOUS INTEGRATION
# Lanes run side by side and the parts of a lane (joined by +) one after the
# other. The lanes share no build folder or model. Each part runs its goals
# in order with -k and writes its own log, which is printed whole when the
# part ends so that parallel output never interleaves. A failed or missing
# part fails the target.
PART_LOG := $(BUILD)/parts
PART_checks := lint elab gen-check regs-check
PART_tables := gen-check regs-check
PART_formal := -j 3 formal
PART_unit := -j 4 unit
PART_top := top-test encoder-check TOP_JOBS=6
PART_mutants := mutants
PART_coverage := coverage
PART_fi := fi-ci FI_BUILD_JOBS=4
PART_px := px-lint px-elab px-regs-check -j 2 px-unit px-top-test PX_TOP_JOBS=3
PART_pxformal := -j 2 px-formal
PART_pxcheck := -j 2 px-coverage px-fi-ci
PART_pxmutants := px-mutants PX_MUTANT_JOBS=4
CI_LANES := checks formal+pxformal unit+coverage top+fi mutants px pxcheck pxmutants
TEST_LANES := tables unit top px

define run_lanes
	@rm -rf $(PART_LOG); mkdir -p $(PART_LOG)
	@part() { \
		echo "start $$1 $$(date -u +%T), log $(PART_LOG)/$$1.log"; begin=$$(date +%s); \
		$(MAKE) --no-print-directory -k $$2 > $(PART_LOG)/$$1.log 2>&1; status=$$?; \
		seconds=$$(( $$(date +%s) - begin )); \
		( flock 9; echo "== $$1"; cat $(PART_LOG)/$$1.log; \
			echo "end $$1 $$(date -u +%T), $$seconds s, exit $$status" ) 9> $(PART_LOG)/lock; \
		echo "$$1 $$seconds $$status" >> $(PART_LOG)/summary; \
	}; \
	$(foreach lane,$(1),( $(foreach p,$(subst +, ,$(lane)),part $(p) "$(PART_$(p))";) ) &) \
	wait; \
	failed=; echo "parts:"; \
	for p in $(subst +, ,$(1)); do \
		result=$$(grep "^$$p " $(PART_LOG)/summary 2>/dev/null); \
		if [ -z "$$result" ]; then echo "  $$p: no result"; failed+=" $$p"; continue; fi; \
		set -- $$result; printf '  %-9s %5d s  exit %d\n' $$1 $$2 $$3; \
		[ $$3 -eq 0 ] || failed+=" $$p"; \
	done; \
	[ -z "$$failed" ] || { echo "failed parts:$$failed"; exit 1; }
endef

ci:
	$(call run_lanes,$(CI_LANES))

test:
	$(call run_lanes,$(TEST_LANES))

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

# The MAC and aligner testbenches again at the reduced sizes of the layout,
# each with the CFG that syn/pnr/config.mk gives its unit. Outside `unit`,
# because the two builds take several minutes.
REDUCED_UNIT_mac := sl_mac_array
REDUCED_UNIT_align := sl_link_align
pnr_cfg = $(word 2,$(shell $(MAKE) -s --no-print-directory -f syn/pnr/config.mk SL_ROOT=$(CURDIR) \
	UNIT=$(1) --eval 'print-cfg: ; $$(info $$(VERILOG_TOP_PARAMS))@:' print-cfg))

.PHONY: unit-reduced unit-mac-reduced unit-align-reduced
unit-reduced: unit-mac-reduced unit-align-reduced

unit-mac-reduced unit-align-reduced: unit-%-reduced:
	@mkdir -p $(BUILD)/unit/$*-reduced
	$(VERILATOR) $(VL_UNIT_FLAGS) -f dv/unit/$*/files.f --top-module tb_sl_$* \
		"-DSL_TB_CFG=$(call pnr_cfg,$(REDUCED_UNIT_$*))" \
		-Mdir $(BUILD)/unit/$*-reduced -o tb > $(BUILD)/unit/$*-reduced/build.log 2>&1 \
		|| { tail -40 $(BUILD)/unit/$*-reduced/build.log; exit 1; }
	$(BUILD)/unit/$*-reduced/tb +verilator+rand+reset+2 +verilator+seed+7 | tee $(BUILD)/unit/$*-reduced/run.log
	@grep -q "tb_sl_$*: PASS" $(BUILD)/unit/$*-reduced/run.log

# CHECKS OF GENERATED AND SHARED FILES
# The encoder cases are written again into the build folder and must equal
# the committed ones file for file.
GEN_CASES := $(BUILD)/gen/cases

gen-check:
	python3 rtl/gen/gen_recip.py --check
	@rm -rf $(GEN_CASES); mkdir -p $(GEN_CASES)
	python3 dv/py/train.py --out $(GEN_CASES)
	@diff -rq --exclude=README.rst dv/tests/cases $(GEN_CASES) \
		|| { diff -r --exclude=README.rst dv/tests/cases $(GEN_CASES) | head -20; \
			echo "gen-check: dv/tests/cases differs from dv/py/train.py"; exit 1; }
	@echo "gen-check: dv/tests/cases equals the output of dv/py/train.py"

regs-check:
	python3 dv/sw/check_regs.py

# ENCODER AGAINST ONNXRUNTIME AND FLOATING POINT (after the case tests)
encoder-check:
	python3 dv/py/check_encoder.py --out $(BUILD)/top/cases

# Distance to the floating-point encoder step by step, and a NORM_SCALE sweep (outside CI)
.PHONY: encoder-budget
encoder-budget:
	python3 dv/py/encoder_budget.py

# FORMAL PROOFS
# One target per proof, so that the proofs can run side by side.
FORMAL_PROOFS := tmr_reg:sl_tmr_reg.sby strobe:sl_strobe.sby store_grant:sl_store_port.sby:grant \
	store_repair:sl_store_port.sby:repair store_scrub:sl_store_port.sby:scrub \
	commit_bound:sl_commit_bound.sby commit_sets:sl_commit_sets.sby
FORMAL_NAMES := $(foreach proof,$(FORMAL_PROOFS),$(firstword $(subst :, ,$(proof))))

.PHONY: $(addprefix formal-,$(FORMAL_NAMES))
formal: $(addprefix formal-,$(FORMAL_NAMES))

$(addprefix formal-,$(FORMAL_NAMES)): formal-%:
	@mkdir -p $(BUILD)/formal
	cd dv/formal && sby -f -d $(abspath $(BUILD))/formal/$* \
		$(wordlist 2,3,$(subst :, ,$(filter $*:%,$(FORMAL_PROOFS))))

clean:
	rm -rf $(BUILD)

# LINT AND ELABORATION
RTL_F := rtl/sl.f
SIM_F := rtl/macros/sim.f

lint:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) -f $(SIM_F) --top-module sl_top
	slang -f $(RTL_F) -f $(SIM_F) --top sl_top --error-limit 20 -Werror
	@for f in $$(syn/flist.sh $(RTL_F)); do \
		verible-verilog-format --verify $$f > /dev/null 2>&1 || { echo "not Verible-formatted: $$f"; exit 1; }; \
	done

elab:
	yosys -q -c syn/elab.tcl

# SYNTHESIS AND SLOW-CORNER TIMING (full size, both blocks)
# The flow's Makefile is not safe under -j or -k, so it is called with -j1 -S
# whatever the caller passes.
SYN_DIR := $(BUILD)/syn

# Every bit of every triplicated register must keep its three copies, of one
# flop type, in the netlist.
define tmr_copy_check
	@set -o pipefail; grep DFF $(1) | grep -oE '\\\S*g_copy\[[012]\]\.copy_q\S*' \
		| sed -E 's/g_copy\[[012]\]/g_copy[*]/' | sort | uniq -c > $(2)
	@awk '$$1 != 3 {print "copies: " $$0; bad = 1} \
		END {print "copies: " NR " triplicated flop bits" (bad ? ", not all in three copies" : ", each in three"); \
		exit bad || NR == 0}' $(2)
endef
AE_SYN_RESULTS := $(SYN_DIR)/results/asap7/shoreline/base
synth: ae-synth px-synth

ae-synth:
	mkdir -p $(SYN_DIR)
	$(MAKE) -j1 -S -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
		SL_ROOT=$(CURDIR) WORK_HOME=$(CURDIR)/$(SYN_DIR) NUM_CORES=$(JOBS) synth
	test -f $(AE_SYN_RESULTS)/1_2_yosys.v
	set -o pipefail; NETLIST=$(AE_SYN_RESULTS)/1_2_yosys.v SL_ROOT=$(CURDIR) \
		sta -no_init -exit syn/sta.tcl 2>&1 | tee $(SYN_DIR)/timing.rpt
	@! grep -q "^Error" $(SYN_DIR)/timing.rpt
	@! grep -q "black box" $(SYN_DIR)/timing.rpt
	@grep -qx "sta-checks: PASS" $(SYN_DIR)/timing.rpt
	$(call tmr_copy_check,$(AE_SYN_RESULTS)/1_2_yosys.v,$(SYN_DIR)/copies.txt)
	@grep -A1 "Chip area for top module" $(SYN_DIR)/reports/asap7/shoreline/base/synth_stat.txt

include dv/top/top.mk
include dv/fi/fi.mk
include dv/cov/cov.mk
include dv/gl/gl.mk
include syn/pnr/pnr.mk
include dv/px/px.mk

# PLANTED TEST BUGS
# The table was drawn once with mutants-draw and is only ever extended.
MUTANT_CONTROL := rtl/sl_timing.sv rtl/timing/sl_slot_count.sv rtl/timing/sl_commit_seq.sv \
	rtl/timing/sl_fcmd_decode.sv rtl/timing/sl_xing_hist.sv rtl/sl_link_align.sv \
	rtl/align/sl_align_lock.sv rtl/sl_weight_store.sv rtl/store/sl_weight_loader.sv \
	rtl/store/sl_weight_scrub.sv rtl/sl_slow_ctrl.sv rtl/prim/sl_i2c_filter.sv \
	rtl/prim/sl_i2c_target.sv rtl/slow/sl_regfile.sv rtl/slow/sl_counters.sv \
	rtl/slow/sl_weight_window.sv rtl/sl_frame_builder.sv rtl/frame/sl_frame_out.sv rtl/sl_mac_array.sv
MUTANT_DATAPATH := rtl/sl_unpack_norm.sv rtl/prim/sl_csa_tree.sv rtl/norm/sl_norm_clamp.sv \
	rtl/norm/sl_norm_decode.sv rtl/norm/sl_norm_mult.sv rtl/norm/sl_norm_sum.sv \
	rtl/mac/sl_act_buffer.sv rtl/mac/sl_conv_requant.sv rtl/mac/sl_mac_lane.sv rtl/mac/sl_mac_tree.sv \
	rtl/mac/sl_weight_ring.sv rtl/align/sl_align_lane.sv rtl/align/sl_sync_search.sv \
	rtl/prim/sl_crc8.sv rtl/frame/sl_delay_line.sv rtl/frame/sl_frame_pack.sv \
	rtl/frame/sl_l1_distance.sv rtl/frame/sl_requant.sv
MUTANT_TESTS := rtl/prim/sl_csa_tree.sv=unit-norm rtl/prim/sl_i2c_filter.sv=unit-slow rtl/prim/sl_i2c_target.sv=unit-slow rtl/prim/sl_crc8.sv=unit-frame rtl/sl_timing.sv=unit-timing rtl/timing=unit-timing rtl/sl_link_align.sv=unit-align \
	rtl/align=unit-align rtl/sl_unpack_norm.sv=unit-norm rtl/norm=unit-norm rtl/sl_mac_array.sv=unit-mac \
	rtl/mac=unit-mac rtl/sl_weight_store.sv=unit-store rtl/store=unit-store \
	rtl/sl_frame_builder.sv=unit-frame rtl/frame=unit-frame rtl/sl_slow_ctrl.sv=unit-slow rtl/slow=unit-slow
MUTANT_JOBS ?= 4

mutants-draw:
	python3 dv/mutants/draw.py --control $(MUTANT_CONTROL) --datapath $(MUTANT_DATAPATH) \
		--count 30 --table dv/mutants/mutants.tsv --test $(MUTANT_TESTS)

# A row that does not build leaves the table, and a later draw of its class replaces it.
REDRAW_KIND ?= datapath
REDRAW_COUNT ?= 2
REDRAW_SEED ?= shoreline-redraw-1
mutants-redraw:
	python3 dv/mutants/draw.py --control $(MUTANT_CONTROL) --datapath $(MUTANT_DATAPATH) \
		--count $(REDRAW_COUNT) --kind $(REDRAW_KIND) --seed $(REDRAW_SEED) \
		--table dv/mutants/mutants.tsv --test $(MUTANT_TESTS)

mutants:
	python3 dv/mutants/run.py --table dv/mutants/mutants.tsv --work $(BUILD)/mutants --jobs $(MUTANT_JOBS)
	python3 dv/mutants/prove.py --table dv/mutants/mutants.tsv --work $(BUILD)/mutants/eqy
