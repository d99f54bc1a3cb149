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
rtl/px/trigger/sl_px_entry_enc.sv
rtl/px/trigger/sl_px_entry_dec.sv
rtl/px/trigger/sl_px_queue_ram.sv
rtl/px/trigger/sl_px_trig_queue.sv
rtl/px/trigger/sl_px_skip_runs.sv
rtl/px/trigger/sl_px_capture.sv
rtl/px/sl_px_trigger.sv
rtl/px/readout/sl_px_group_scan.sv
rtl/px/readout/sl_px_out_fifo.sv
rtl/px/readout/sl_px_read_seq.sv
rtl/px/sl_px_readout.sv
rtl/px/sl_px_top.sv
