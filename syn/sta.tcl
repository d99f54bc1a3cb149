# Slow-corner timing of the synthesized netlist.
set platform $::env(FLOW_HOME)/platforms/asap7
foreach lib [glob $platform/lib/NLDM/*SS*.lib*] {
  if {[string match *SRAM* $lib] || [string match *FAKE* $lib] && ![string match *RVT* $lib]} { continue }
  read_liberty $lib
}
read_liberty $platform/lib/NLDM/fakeram_256x64.lib
read_liberty $platform/lib/NLDM/fakeram_512x8.lib
read_verilog $::env(NETLIST)
link_design sl_top
read_sdc $::env(SL_ROOT)/syn/constraint.sdc
report_checks -path_delay max -group_path_count 10 -format end
report_checks -path_delay max -fields {slew cap} -digits 1
report_worst_slack -max
report_tns
