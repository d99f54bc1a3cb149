[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL sl_prim_pkg.sv sl_pkg.sv sl_voter.sv sl_tmr_reg.sv sl_secded_enc.sv sl_crc8.sv sl_slot_phase.sv sl_slot_count.sv sl_frame_out.sv sl_strobe_fv.sv --top sl_strobe_fv
prep -top sl_strobe_fv
async2sync

[files]
../../rtl/prim/sl_prim_pkg.sv
../../rtl/sl_pkg.sv
../../rtl/prim/sl_voter.sv
../../rtl/prim/sl_tmr_reg.sv
../../rtl/prim/sl_secded_enc.sv
../../rtl/prim/sl_crc8.sv
../../rtl/prim/sl_slot_phase.sv
../../rtl/timing/sl_slot_count.sv
../../rtl/frame/sl_frame_out.sv
sl_strobe_fv.sv
