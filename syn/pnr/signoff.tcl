set report $::env(REPORTS_DIR)/6_signoff.rpt
set out [open $report w]

# ROUTED NETS
set block [ord::get_db_block]
set routed 0
set total 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr total
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
puts $out "nets_routed $routed"
puts $out "nets_total $total"

# AREA AND CELLS
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP}} {
    continue
  }
  if {[string match TAPCELL* [$master getName]] || [string match DECAP* [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
}
puts $out [format "cells %d" $cells]
puts $out [format "area_um2 %.1f" $area]

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  puts $out [format "setup_ws %s %.3f" $corner [worst_slack -max -scene $corner]]
  puts $out [format "hold_ws %s %.3f" $corner [worst_slack -min -scene $corner]]
}
close $out

# WORST PATHS PER CORNER
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -scenes $corner -path_delay $delay -group_path_count 5 -format end \
      >> $::env(REPORTS_DIR)/6_signoff_paths.rpt
    report_checks -scenes $corner -path_delay $delay -fields {fanout cap slew} -digits 1 \
      >> $::env(REPORTS_DIR)/6_signoff_paths.rpt
  }
}
