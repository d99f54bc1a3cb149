# Slow-corner timing of the synthesized netlist.
set platform $::env(FLOW_HOME)/platforms/asap7
foreach lib [glob $platform/lib/NLDM/*RVT_SS*.lib*] {
  read_liberty $lib
}
read_liberty $platform/lib/NLDM/fakeram_256x64.lib
read_liberty $platform/lib/NLDM/fakeram_512x8.lib
read_verilog $::env(NETLIST)
link_design sl_top
read_sdc $::env(SL_ROOT)/syn/constraint.sdc

# REPORT AND JUDGEMENT
source $::env(SL_ROOT)/syn/sta_checks.tcl
sl_report_timing
sl_check_timing
sl_check_majority rst_vote_n {u_rst_gen.g_sync[0].u_sync/rst_no u_rst_gen.g_sync[1].u_sync/rst_no u_rst_gen.g_sync[2].u_sync/rst_no}
sl_finish
