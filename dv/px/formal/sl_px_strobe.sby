[options]
mode prove
# CI runs seven lanes on eight cores, where a proof of 80 s alone took
# over 300 s, so each proof gets 900 s of wall clock.
timeout 900

[engines]
abc pdr

[script]
read_slang -D FORMAL sl_prim_pkg.sv sl_px_pkg.sv sl_voter.sv sl_tmr_reg.sv sl_release_mask.sv sl_secded_enc.sv sl_secded_dec.sv sl_ram_flop.sv sl_crc8.sv sl_fcmd_vote.sv sl_px_fcmd_decode.sv sl_slot_phase.sv sl_px_slot_count.sv sl_px_run_cfg.sv sl_px_label_hist.sv sl_px_timing.sv sl_px_group_scan.sv sl_px_read_seq.sv sl_px_out_fifo.sv sl_px_readout.sv sl_px_strobe_fv.sv --top sl_px_strobe_fv
prep -top sl_px_strobe_fv
async2sync
# Every copy of a triplicated register has the same input and reset here,
# so merging the copies keeps the model exact.
flatten
setattr -unset keep w:*
opt_merge -share_all
opt_clean

[files]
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
../../../rtl/px/timing/sl_px_fcmd_decode.sv
../../../rtl/prim/sl_slot_phase.sv
../../../rtl/px/timing/sl_px_slot_count.sv
../../../rtl/px/timing/sl_px_run_cfg.sv
../../../rtl/px/timing/sl_px_label_hist.sv
../../../rtl/px/sl_px_timing.sv
../../../rtl/px/readout/sl_px_group_scan.sv
../../../rtl/px/readout/sl_px_read_seq.sv
../../../rtl/px/readout/sl_px_out_fifo.sv
../../../rtl/px/sl_px_readout.sv
sl_px_strobe_fv.sv
