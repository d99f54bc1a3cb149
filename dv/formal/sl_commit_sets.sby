[options]
mode prove
depth 4
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --blackboxed-module fakeram_256x64 --blackboxed-module fakeram_512x8 sl_prim_pkg.sv sl_pkg.sv sl_voter.sv sl_tmr_reg.sv sl_secded_enc.sv sl_secded_dec.sv fakeram_256x64.sv fakeram_512x8.sv sl_sram_weight.sv sl_slot_phase.sv sl_slot_count.sv sl_commit_seq.sv sl_weight_loader.sv sl_weight_scrub.sv sl_weight_store.sv sl_commit_env_fv.sv sl_set_track_fv.sv sl_commit_sets_fv.sv --top sl_commit_sets_fv
prep -top sl_commit_sets_fv
# The SRAM macros are cut, so every read returns any word, double errors included.
cutpoint -blackbox
async2sync
# The copies of each triplicated register share one input and one reset here,
# so merging them keeps the model exact.
flatten
setattr -unset keep w:*
opt_merge -share_all
opt_clean

[files]
../../rtl/prim/sl_prim_pkg.sv
../../rtl/sl_pkg.sv
../../rtl/prim/sl_voter.sv
../../rtl/prim/sl_tmr_reg.sv
../../rtl/prim/sl_secded_enc.sv
../../rtl/prim/sl_secded_dec.sv
../../rtl/macros/fakeram_256x64.sv
../../rtl/macros/fakeram_512x8.sv
../../rtl/store/sl_sram_weight.sv
../../rtl/prim/sl_slot_phase.sv
../../rtl/timing/sl_slot_count.sv
../../rtl/timing/sl_commit_seq.sv
../../rtl/store/sl_weight_loader.sv
../../rtl/store/sl_weight_scrub.sv
../../rtl/sl_weight_store.sv
sl_commit_env_fv.sv
sl_set_track_fv.sv
sl_commit_sets_fv.sv
