-f rtl/prim/files.f
rtl/px/sl_px_pkg.sv
rtl/px/hit/sl_px_flop_array.sv
rtl/px/hit/sl_px_hit_count.sv
dv/px/unit/count/tb_sl_px_count.sv
