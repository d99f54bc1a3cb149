# Slow-corner timing of the synthesized Shoreline-PX netlist.
set platform $::env(FLOW_HOME)/platforms/asap7
foreach lib [glob $platform/lib/NLDM/*RVT_SS*.lib*] {
  read_liberty $lib
}
foreach macro {fakeram7_256x32 fakeram_256x128 fakeram7_64x256} {
  read_liberty $platform/lib/NLDM/$macro.lib
}
read_verilog $::env(NETLIST)
link_design sl_px_top
read_sdc $::env(SL_ROOT)/syn/px/constraint.sdc

# Before placement the reset nets are not buffered, so only the core_clock
# group (data pins) is meaningful here.
report_checks -path_delay max -path_group core_clock -group_path_count 20 -format end
report_checks -path_delay max -path_group core_clock -fields {slew cap} -digits 1

# The input pins reach their first flops with a zero minimum delay and ideal
# clocks here, so their hold is repaired and judged in the unit layouts,
# which keep the same zero minimum delay on those pins.
puts "HOLD FROM FLOPS AND MACROS"
report_checks -path_delay min -path_group core_clock -from [all_registers -clock_pins] \
  -group_path_count 5 -format end
puts "HOLD FROM INPUT PINS"
report_checks -path_delay min -path_group core_clock -from [all_inputs] -group_path_count 5 -format end

# JUDGEMENT
source $::env(SL_ROOT)/syn/sta_checks.tcl
sl_check_timing
sl_check_majority rst_vote_n {u_rst_gen.g_sync[0].u_sync/rst_no u_rst_gen.g_sync[1].u_sync/rst_no u_rst_gen.g_sync[2].u_sync/rst_no}
sl_finish
