-f rtl/prim/files.f
rtl/px/sl_px_pkg.sv
rtl/macros/fakeram7_256x32.sv
rtl/px/hit/sl_px_flop_array.sv
rtl/px/hit/sl_px_hit_count.sv
rtl/px/hit/sl_px_hit_lane.sv
rtl/px/sl_px_hit_in.sv
rtl/px/hit/sl_px_hit_ram.sv
rtl/px/sl_px_hit_mem.sv
dv/px/unit/lane/tb_sl_px_lane.sv
