-f rtl/sl_common.f
dv/formal/sl_tmr_reg_fv.sv
dv/unit/prim/tb_sl_prim.sv
