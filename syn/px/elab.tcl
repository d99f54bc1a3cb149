# Structural checks of Shoreline-PX, with the memory macros as black boxes.
set platform $::env(FLOW_HOME)/platforms/asap7
foreach macro {fakeram7_256x32 fakeram_256x128 fakeram7_64x256} {
  yosys read_liberty -lib $platform/lib/NLDM/$macro.lib
}
yosys read_slang -f rtl/px/sl_px.f --top sl_px_top -D SYNTHESIS
yosys hierarchy -check -top sl_px_top
yosys proc

# Initial values are dropped by synthesis without a warning.
yosys select -assert-none a:init
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

yosys flatten
yosys opt_clean
yosys check -assert
