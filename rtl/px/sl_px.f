-f rtl/prim/files.f
rtl/px/sl_px_pkg.sv
rtl/px/timing/sl_px_fcmd_decode.sv
rtl/px/timing/sl_px_slot_count.sv
rtl/px/timing/sl_px_run_cfg.sv
rtl/px/timing/sl_px_label_hist.sv
rtl/px/sl_px_timing.sv
rtl/px/slow/sl_px_counters.sv
rtl/px/slow/sl_px_regfile.sv
rtl/px/sl_px_slow_ctrl.sv
rtl/px/hit/sl_px_flop_array.sv
rtl/px/hit/sl_px_hit_count.sv
rtl/px/hit/sl_px_hit_lane.sv
rtl/px/sl_px_hit_in.sv
rtl/px/hit/sl_px_hit_ram.sv
rtl/px/sl_px_hit_mem.sv
rtl/px/table/sl_px_table_ram.sv
rtl/px/sl_px_bx_table.sv
rtl/px/sl_px_top.sv
