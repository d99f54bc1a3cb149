../../../rtl/prim/sl_prim_pkg.sv
../../../rtl/px/sl_px_pkg.sv
../../../rtl/prim/sl_voter.sv
../../../rtl/prim/sl_tmr_reg.sv
../../../rtl/prim/sl_release_mask.sv
../../../rtl/prim/sl_secded_enc.sv
../../../rtl/prim/sl_secded_dec.sv
../../../rtl/prim/sl_ram_flop.sv
../../../rtl/prim/sl_crc8.sv
../../../rtl/prim/sl_fcmd_vote.sv
../../../rtl/prim/sl_slot_phase.sv
../../../rtl/macros/fakeram7_64x256.sv
../../../rtl/macros/fakeram_256x128.sv
../../../rtl/px/timing/sl_px_fcmd_decode.sv
../../../rtl/px/timing/sl_px_slot_count.sv
../../../rtl/px/timing/sl_px_run_cfg.sv
../../../rtl/px/timing/sl_px_label_hist.sv
../../../rtl/px/sl_px_timing.sv
../../../rtl/px/hit/sl_px_flop_array.sv
../../../rtl/px/hit/sl_px_hit_count.sv
../../../rtl/px/hit/sl_px_hit_lane.sv
../../../rtl/px/table/sl_px_table_ram.sv
../../../rtl/px/sl_px_bx_table.sv
../../../rtl/px/trigger/sl_px_queue_ram.sv
../../../rtl/px/trigger/sl_px_entry_enc.sv
../../../rtl/px/trigger/sl_px_entry_dec.sv
../../../rtl/px/trigger/sl_px_trig_queue.sv
../../../rtl/px/trigger/sl_px_skip_runs.sv
../../../rtl/px/trigger/sl_px_capture.sv
../../../rtl/px/sl_px_trigger.sv
../../../rtl/px/readout/sl_px_group_scan.sv
../../../rtl/px/readout/sl_px_read_seq.sv
../../../rtl/px/readout/sl_px_out_fifo.sv
../../../rtl/px/sl_px_readout.sv
sl_px_lane_fv.sv
sl_px_queue_fv.sv
sl_px_trigger_fv.sv
sl_px_strobe_fv.sv
tb_sl_px_formal.sv
