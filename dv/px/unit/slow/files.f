-f rtl/prim/files.f
rtl/px/sl_px_pkg.sv
rtl/px/slow/sl_px_counters.sv
rtl/px/slow/sl_px_regfile.sv
rtl/px/sl_px_slow_ctrl.sv
dv/px/unit/slow/tb_sl_px_slow.sv
