[options]
mode prove
# CI runs seven lanes on eight cores, where a proof of 80 s alone took
# over 300 s, so each proof gets 900 s of wall clock.
timeout 900

[engines]
abc pdr

[script]
read_slang -D FORMAL sl_prim_pkg.sv sl_px_pkg.sv sl_voter.sv sl_tmr_reg.sv sl_secded_enc.sv sl_secded_dec.sv fakeram7_64x256.sv sl_px_queue_ram.sv sl_px_entry_enc.sv sl_px_entry_dec.sv sl_px_trig_queue.sv sl_px_queue_fv.sv --top sl_px_queue_fv
prep -top sl_px_queue_fv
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
../../../rtl/prim/sl_secded_enc.sv
../../../rtl/prim/sl_secded_dec.sv
../../../rtl/macros/fakeram7_64x256.sv
../../../rtl/px/trigger/sl_px_queue_ram.sv
../../../rtl/px/trigger/sl_px_entry_enc.sv
../../../rtl/px/trigger/sl_px_entry_dec.sv
../../../rtl/px/trigger/sl_px_trig_queue.sv
sl_px_queue_fv.sv
