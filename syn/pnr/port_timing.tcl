set platform $::env(FLOW_HOME)/platforms/asap7
define_corners WC BC
foreach {corner process} {WC SS BC FF} {
  foreach lib [glob $platform/lib/NLDM/*RVT_${process}_nldm*.lib*] {
    read_liberty -corner $corner $lib
  }
  foreach macro $::env(MACROS) {
    read_liberty -corner $corner $platform/lib/NLDM/$macro.lib
  }
}
read_verilog $::env(NETLIST)
link_design $::env(UNIT)

set clk_period [exec sed -nE {s/^set clk_period ([0-9]+).*/\1/p} $::env(CLOCK_SDC)]
create_clock -name core_clock -period $clk_period [get_ports clk_i]
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay 0 -clock core_clock $data_inputs
set_output_delay 0 -clock core_clock [all_outputs]

# PORT GROUPS
proc port_groups {ports} {
  set groups [dict create]
  foreach port $ports {
    regsub {\[[0-9]+\]$} [get_full_name $port] {} name
    dict lappend groups $name $port
  }
  return $groups
}

proc worst {args} {
  set paths [find_timing_paths {*}$args -group_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    return none
  }
  return [format %.1f [get_property [lindex $paths 0] slack]]
}

# One line per port group, slacks in ps with zero external delay.
set out [open $::env(PORTS_FILE) w]
puts $out "unit\tport\tdir\tsetup_slack\thold_slack\tthrough_slack"
dict for {name ports} [port_groups $data_inputs] {
  set setup [worst -from $ports -path_delay max]
  set hold [worst -from $ports -path_delay min]
  set through [worst -from $ports -to [all_outputs] -path_delay max]
  puts $out "$::env(UNIT)\t$name\tin\t$setup\t$hold\t$through"
}
dict for {name ports} [port_groups [all_outputs]] {
  set setup [worst -to $ports -path_delay max]
  set hold [worst -to $ports -path_delay min]
  set through [worst -from $data_inputs -to $ports -path_delay max]
  puts $out "$::env(UNIT)\t$name\tout\t$setup\t$hold\t$through"
}
close $out
