-f rtl/sl_common.f
-f rtl/norm/files.f
dv/unit/norm/tb_sl_norm.sv
