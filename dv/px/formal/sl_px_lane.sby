[tasks]
pointers
record
data
counts

[options]
# CI runs seven lanes on eight cores, where a proof of 80 s alone took
# over 300 s, so each proof gets 900 s of wall clock.
timeout 900
pointers: mode prove
pointers: depth 4
record: mode prove
record: depth 4
data: mode bmc
data: depth 40
counts: mode prove
counts: depth 4

[engines]
pointers: smtbmc yices
record: smtbmc boolector
data: abc bmc3
counts: smtbmc yices

[script]
# Free crossing values let the acceptance rules give any verdict.
pointers: read_slang --blackboxed-module fakeram_256x128 -D FORMAL -D LANE_POINTERS -G EXACT_TIME=0 sl_prim_pkg.sv sl_px_pkg.sv sl_voter.sv sl_tmr_reg.sv sl_secded_enc.sv sl_secded_dec.sv sl_release_mask.sv sl_px_flop_array.sv sl_px_hit_count.sv sl_px_hit_lane.sv fakeram_256x128.sv sl_px_table_ram.sv sl_px_bx_table.sv sl_px_lane_fv.sv --top sl_px_lane_fv
record: read_slang --blackboxed-module fakeram_256x128 -D FORMAL -D LANE_RECORD -G EXACT_TIME=0 sl_prim_pkg.sv sl_px_pkg.sv sl_voter.sv sl_tmr_reg.sv sl_secded_enc.sv sl_secded_dec.sv sl_release_mask.sv sl_px_flop_array.sv sl_px_hit_count.sv sl_px_hit_lane.sv fakeram_256x128.sv sl_px_table_ram.sv sl_px_bx_table.sv sl_px_lane_fv.sv --top sl_px_lane_fv
data: read_slang --blackboxed-module fakeram_256x128 -D FORMAL -D LANE_DATA -G EXACT_TIME=0 sl_prim_pkg.sv sl_px_pkg.sv sl_voter.sv sl_tmr_reg.sv sl_secded_enc.sv sl_secded_dec.sv sl_release_mask.sv sl_px_flop_array.sv sl_px_hit_count.sv sl_px_hit_lane.sv fakeram_256x128.sv sl_px_table_ram.sv sl_px_bx_table.sv sl_px_lane_fv.sv --top sl_px_lane_fv
# The count proofs follow the crossing numbers as the timing unit counts them.
counts: read_slang --blackboxed-module fakeram_256x128 -D FORMAL -D LANE_COUNTS sl_prim_pkg.sv sl_px_pkg.sv sl_voter.sv sl_tmr_reg.sv sl_secded_enc.sv sl_secded_dec.sv sl_release_mask.sv sl_px_flop_array.sv sl_px_hit_count.sv sl_px_hit_lane.sv fakeram_256x128.sv sl_px_table_ram.sv sl_px_bx_table.sv sl_px_lane_fv.sv --top sl_px_lane_fv
prep -top sl_px_lane_fv
# The table rows are not read here, so the row macros are cut.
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
../../../rtl/prim/sl_secded_enc.sv
../../../rtl/prim/sl_secded_dec.sv
../../../rtl/prim/sl_release_mask.sv
../../../rtl/px/hit/sl_px_flop_array.sv
../../../rtl/px/hit/sl_px_hit_count.sv
../../../rtl/px/hit/sl_px_hit_lane.sv
../../../rtl/macros/fakeram_256x128.sv
../../../rtl/px/table/sl_px_table_ram.sv
../../../rtl/px/sl_px_bx_table.sv
sl_px_lane_fv.sv
