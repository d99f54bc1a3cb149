rtl/macros/fakeram_256x64.sv
rtl/macros/fakeram_512x8.sv
