[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL sl_prim_pkg.sv sl_pkg.sv sl_voter.sv sl_tmr_reg.sv sl_tmr_reg_fv.sv --top sl_tmr_reg_fv
prep -top sl_tmr_reg_fv
async2sync

[files]
../../rtl/prim/sl_prim_pkg.sv
../../rtl/sl_pkg.sv
../../rtl/prim/sl_voter.sv
../../rtl/prim/sl_tmr_reg.sv
sl_tmr_reg_fv.sv
