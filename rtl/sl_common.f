-f rtl/prim/files.f
rtl/sl_pkg.sv
