-f rtl/prim/files.f
rtl/px/sl_px_pkg.sv
rtl/macros/fakeram_256x128.sv
rtl/px/table/sl_px_table_ram.sv
rtl/px/sl_px_bx_table.sv
dv/px/unit/table/tb_sl_px_table.sv
