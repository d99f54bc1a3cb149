-f rtl/sl_common.f
dv/unit/prim/tb_sl_prim.sv
