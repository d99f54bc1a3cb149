[tasks]
count
free
skip_head

[options]
# CI runs seven lanes on eight cores, where a proof of 80 s alone took
# over 300 s, so each proof gets 900 s of wall clock.
timeout 900
count: mode prove
count: depth 4
free: mode prove
free: depth 8
# The first skip entry at the head with an entry behind it is reached in
# step 44.
skip_head: mode cover
skip_head: depth 48

[engines]
count: smtbmc yices
free: smtbmc yices
skip_head: smtbmc yices

[script]
# The queue memory is cut, so every read returns any word.
count: read_slang -D FORMAL -D TRIGGER_COUNT --blackboxed-module fakeram7_64x256 sl_prim_pkg.sv sl_px_pkg.sv sl_voter.sv sl_tmr_reg.sv sl_release_mask.sv sl_secded_enc.sv sl_secded_dec.sv fakeram7_64x256.sv sl_px_queue_ram.sv sl_px_entry_enc.sv sl_px_entry_dec.sv sl_px_trig_queue.sv sl_px_skip_runs.sv sl_px_capture.sv sl_px_trigger.sv sl_px_trigger_fv.sv --top sl_px_trigger_fv
~count: read_slang -D FORMAL -D TRIGGER_COUNT -D TRIGGER_FREE -G DEPTH=2 --blackboxed-module fakeram7_64x256 sl_prim_pkg.sv sl_px_pkg.sv sl_voter.sv sl_tmr_reg.sv sl_release_mask.sv sl_secded_enc.sv sl_secded_dec.sv fakeram7_64x256.sv sl_px_queue_ram.sv sl_px_entry_enc.sv sl_px_entry_dec.sv sl_px_trig_queue.sv sl_px_skip_runs.sv sl_px_capture.sv sl_px_trigger.sv sl_px_trigger_fv.sv --top sl_px_trigger_fv
prep -top sl_px_trigger_fv
cutpoint -blackbox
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
../../../rtl/macros/fakeram7_64x256.sv
../../../rtl/px/trigger/sl_px_queue_ram.sv
../../../rtl/px/trigger/sl_px_entry_enc.sv
../../../rtl/px/trigger/sl_px_entry_dec.sv
../../../rtl/px/trigger/sl_px_trig_queue.sv
../../../rtl/px/trigger/sl_px_skip_runs.sv
../../../rtl/px/trigger/sl_px_capture.sv
../../../rtl/px/sl_px_trigger.sv
sl_px_trigger_fv.sv
