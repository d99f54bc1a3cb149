[tasks]
count
free

[options]
# CI runs seven lanes on eight cores, where a proof of 80 s alone took
# over 300 s, so each proof gets 900 s of wall clock.
timeout 900
count: mode prove
count: depth 4
free: mode bmc
free: depth 40

[engines]
count: smtbmc yices
free: abc bmc3

[script]
# The queue memory is cut, so every read returns any word.
count: read_slang -D FORMAL -D TRIGGER_COUNT --blackboxed-module fakeram7_64x256 sl_prim_pkg.sv sl_px_pkg.sv sl_voter.sv sl_tmr_reg.sv sl_release_mask.sv sl_secded_enc.sv sl_secded_dec.sv fakeram7_64x256.sv sl_px_queue_ram.sv sl_px_entry_enc.sv sl_px_entry_dec.sv sl_px_trig_queue.sv sl_px_skip_runs.sv sl_px_capture.sv sl_px_trigger.sv sl_px_trigger_fv.sv --top sl_px_trigger_fv
free: read_slang -D FORMAL -D TRIGGER_COUNT -D TRIGGER_FREE -G DEPTH=2 --blackboxed-module fakeram7_64x256 sl_prim_pkg.sv sl_px_pkg.sv sl_voter.sv sl_tmr_reg.sv sl_release_mask.sv sl_secded_enc.sv sl_secded_dec.sv fakeram7_64x256.sv sl_px_queue_ram.sv sl_px_entry_enc.sv sl_px_entry_dec.sv sl_px_trig_queue.sv sl_px_skip_runs.sv sl_px_capture.sv sl_px_trigger.sv sl_px_trigger_fv.sv --top sl_px_trigger_fv
prep -top sl_px_trigger_fv
cutpoint -blackbox
# The queue proof covers the stages, so the free pointer proof cuts their
# decoders and holds the head and next entries to the harness record.
free: cutpoint */u_head_dec */u_next_dec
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
