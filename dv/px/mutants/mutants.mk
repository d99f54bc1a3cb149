# PLANTED TEST BUGS
# The table was drawn once with px-mutants-draw, and later draws only add rows.
PX_MUTANT_CONTROL := rtl/px/sl_px_timing.sv rtl/px/timing/sl_px_fcmd_decode.sv \
	rtl/px/timing/sl_px_slot_count.sv rtl/px/timing/sl_px_run_cfg.sv \
	rtl/px/sl_px_slow_ctrl.sv rtl/px/slow/sl_px_regfile.sv rtl/px/slow/sl_px_counters.sv \
	rtl/px/sl_px_hit_in.sv rtl/px/hit/sl_px_hit_lane.sv rtl/px/sl_px_bx_table.sv \
	rtl/px/sl_px_trigger.sv rtl/px/trigger/sl_px_capture.sv rtl/px/trigger/sl_px_skip_runs.sv \
	rtl/px/trigger/sl_px_trig_queue.sv rtl/px/readout/sl_px_read_seq.sv
PX_MUTANT_DATAPATH := rtl/px/trigger/sl_px_entry_enc.sv rtl/px/trigger/sl_px_entry_dec.sv \
	rtl/px/hit/sl_px_hit_ram.sv rtl/px/sl_px_hit_mem.sv rtl/px/table/sl_px_table_ram.sv \
	rtl/px/trigger/sl_px_queue_ram.sv rtl/px/readout/sl_px_out_fifo.sv rtl/px/sl_px_readout.sv \
	rtl/px/readout/sl_px_group_scan.sv rtl/px/timing/sl_px_label_hist.sv \
	rtl/px/hit/sl_px_flop_array.sv rtl/px/hit/sl_px_hit_count.sv
PX_MUTANT_TESTS := rtl/px/sl_px_timing.sv=px-unit-timing rtl/px/timing=px-unit-timing \
	rtl/px/sl_px_slow_ctrl.sv=px-unit-slow rtl/px/slow=px-unit-slow \
	rtl/px/sl_px_hit_in.sv=px-unit-lane rtl/px/sl_px_hit_mem.sv=px-unit-lane rtl/px/hit=px-unit-lane \
	rtl/px/sl_px_bx_table.sv=px-unit-table rtl/px/table=px-unit-table \
	rtl/px/sl_px_trigger.sv=px-unit-trigger rtl/px/trigger=px-unit-trigger \
	rtl/px/sl_px_readout.sv=px-unit-readout rtl/px/readout=px-unit-readout
PX_MUTANT_SEED := shoreline-px
PX_MUTANT_JOBS ?= 2
PX_MUTANT_WORK := $(BUILD)/px/mutants
# Every copy builds its testbench once and runs it for a few seconds, so the
# C++ is compiled without optimization to save most of the compile time. The
# slow-control testbench runs 16 ms of I2C traffic instead, which takes about
# 270 s without optimization and 60 s with -O1 on the evaluation code.
PX_MUTANT_MAKE_VARS := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
PX_MUTANT_TEST_VARS := px-unit-slow:OPT_FAST=-O1
# The proofs cut the memory macros, so none holds a macro array.
PX_MUTANT_MACROS := fakeram7_256x32 fakeram_256x128 fakeram7_64x256

.PHONY: px-mutants-draw px-mutants-redraw px-mutants

px-mutants-draw:
	python3 dv/mutants/draw.py --control $(PX_MUTANT_CONTROL) --datapath $(PX_MUTANT_DATAPATH) \
		--count 30 --seed $(PX_MUTANT_SEED) --table dv/px/mutants/mutants.tsv --test $(PX_MUTANT_TESTS)

# A row whose line is gone or that does not build leaves the table with its
# reason in removed.tsv, and a later draw of its class replaces it.
PX_REDRAW_KIND ?= control
PX_REDRAW_COUNT ?= 2
PX_REDRAW_SEED ?= shoreline-px-redraw-1
px-mutants-redraw:
	python3 dv/mutants/draw.py --control $(PX_MUTANT_CONTROL) --datapath $(PX_MUTANT_DATAPATH) \
		--count $(PX_REDRAW_COUNT) --kind $(PX_REDRAW_KIND) --seed $(PX_REDRAW_SEED) \
		--table dv/px/mutants/mutants.tsv --test $(PX_MUTANT_TESTS)

# Every survivor that is not waived goes on to the equivalence check, and
# the target fails on any row that is neither killed, proved nor waived.
# A loop bound planted one past the end indexes past a packed array, which
# slang rejects and Verilator only warns about, so slang is told to warn too.
px-mutants:
	@rm -f $(PX_MUTANT_WORK)/survivors.txt
	python3 dv/mutants/run.py --table dv/px/mutants/mutants.tsv --work $(PX_MUTANT_WORK) \
		--jobs $(PX_MUTANT_JOBS) --survivors $(PX_MUTANT_WORK)/survivors.txt --baseline \
		--make-vars $(PX_MUTANT_MAKE_VARS) --test-vars $(PX_MUTANT_TEST_VARS)
	python3 dv/mutants/prove.py --table dv/px/mutants/mutants.tsv --work $(PX_MUTANT_WORK)/eqy \
		--common $(PX_F) $(PX_SIM_F) --survivors $(PX_MUTANT_WORK)/survivors.txt \
		--jobs $(PX_MUTANT_JOBS) --slang-flags=-Wno-error=index-oob --cut $(PX_MUTANT_MACROS)
