# Structural checks of the whole design, with the weight SRAM macros as black boxes.
set platform $::env(FLOW_HOME)/platforms/asap7
yosys read_liberty -lib $platform/lib/NLDM/fakeram_256x64.lib
yosys read_liberty -lib $platform/lib/NLDM/fakeram_512x8.lib
yosys read_slang -f rtl/sl.f --top sl_top -D SYNTHESIS
yosys hierarchy -check -top sl_top
yosys proc

# Initial values are dropped by synthesis without a warning.
yosys select -assert-none a:init
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

yosys flatten
yosys opt_clean
yosys check -assert
