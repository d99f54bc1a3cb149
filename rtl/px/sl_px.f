-f rtl/prim/files.f
rtl/px/sl_px_pkg.sv
