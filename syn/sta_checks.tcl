namespace eval sl_checks {
  variable failures {}
  variable group core_clock
}

proc sl_fail {what} {
  lappend sl_checks::failures $what
  puts "sl_checks: FAIL $what"
}

proc sl_number {name value} {
  if {![string is double -strict $value]} {
    error "$name: '$value' is not a number"
  }
  return $value
}

# The path of least slack among those find_timing_paths returns for args, or
# "" when there is none.
proc sl_worst_path {args} {
  set worst ""
  foreach path [find_timing_paths {*}$args -path_group $sl_checks::group \
                  -group_path_count 1 -endpoint_path_count 1 -sort_by_slack] {
    set slack [sl_number slack [get_property $path slack]]
    if {$worst eq "" || $slack < $worst_slack} {
      set worst $path
      set worst_slack $slack
    }
  }
  return $worst
}

# One summary line for the worst path of a query. judge: fail on negative
# slack. A query that finds no path fails whether judged or not, since every
# checked quantity must exist in both designs. Returns the slack.
proc sl_slack_check {name judge args} {
  set path [sl_worst_path {*}$args]
  if {$path eq ""} {
    puts "$name: no path found ($args)"
    sl_fail "$name: no path found"
    return ""
  }
  set slack [sl_number "$name slack" [get_property $path slack]]
  set endpoint [get_full_name [get_property $path endpoint]]
  set startpoint [get_full_name [get_property $path startpoint]]
  if {!$judge} {
    set verdict "(not judged at synthesis)"
  } elseif {$slack < 0} {
    set verdict FAIL
  } else {
    set verdict PASS
  }
  puts [format "%s: slack %.1f ps endpoint %s startpoint %s %s" \
          $name $slack $endpoint $startpoint $verdict]
  if {$verdict eq "FAIL"} {
    sl_fail "$name: negative slack $slack"
  }
  return $slack
}

# Before placement the reset nets are not buffered, so only the core_clock
# group (data pins) is meaningful.
proc sl_report_timing {} {
  set group $sl_checks::group
  report_checks -path_delay max -path_group $group -group_path_count 20 -format end
  report_checks -path_delay max -path_group $group -fields {slew cap} -digits 1
  puts "HOLD FROM FLOPS AND MACROS"
  report_checks -path_delay min -path_group $group -from [all_registers -clock_pins] \
    -group_path_count 5 -format end
  puts "HOLD FROM INPUT PINS"
  report_checks -path_delay min -path_group $group -from [all_inputs] -group_path_count 5 -format end
}

# Hold from input ports is printed only. Those flops take a pin with a zero
# minimum input delay and ideal clocks here, and place and route repairs and
# judges their hold in the unit that holds them.
proc sl_check_timing {} {
  puts ""
  puts "TIMING JUDGEMENT (group $sl_checks::group)"
  # find_timing_paths ignores an unknown -path_group and returns every group.
  if {![sta::is_path_group_name $sl_checks::group]} {
    error "no path group $sl_checks::group (groups: [sta::path_group_names])"
  }
  sl_slack_check setup_ws 1 -path_delay max
  set reg [sl_slack_check hold_ws_reg 1 -path_delay min -from [all_registers -clock_pins]]
  set input [sl_slack_check hold_ws_input 0 -path_delay min -from [all_inputs]]
  # Every hold path must start at a register, a macro or an input port; a
  # worse path from elsewhere would escape both checks above.
  set all [sl_worst_path -path_delay min]
  if {$all eq "" || $reg eq "" || $input eq ""} {
    sl_fail "hold_ws_all: a hold query found no path"
    return
  }
  set all_slack [sl_number "hold_ws_all slack" [get_property $all slack]]
  set covered [expr {min($reg, $input)}]
  if {$all_slack < $covered - 0.01} {
    puts [format "hold_ws_all: slack %.1f ps startpoint %s is neither register nor input FAIL" \
            $all_slack [get_full_name [get_property $all startpoint]]]
    sl_fail "hold_ws_all: path from neither register nor input"
  } else {
    puts [format "hold_ws_all: slack %.1f ps, every hold path starts at a register, macro or input PASS" \
            $all_slack]
  }
}

# The net must be driven by exactly one cell, a majority gate (MAJ*) whose
# three inputs are driven, one each, by the pins named in drivers. Followed by
# connectivity, so net names chosen by synthesis do not matter.
proc sl_check_majority {net_name drivers} {
  set net [get_nets $net_name]
  if {[llength $net] != 1} {
    sl_fail "maj_check: no single net $net_name"
    return
  }
  set out [get_pins -of_objects $net -filter "direction == output"]
  set ports [get_ports -quiet -of_objects $net]
  if {[llength $out] != 1 || [llength $ports] != 0} {
    sl_fail "maj_check: $net_name has [llength $out] driver pins and [llength $ports] ports"
    return
  }
  set cell [get_cells -of_objects $out]
  set ref [get_property $cell ref_name]
  if {![string match MAJ* $ref]} {
    sl_fail "maj_check: $net_name is driven by [get_full_name $out] ($ref), not a MAJ cell"
    return
  }
  set inputs [get_pins -of_objects $cell -filter "direction == input"]
  set found {}
  set desc {}
  foreach pin $inputs {
    set in_net [get_nets -of_objects $pin]
    set in_drv [get_pins -of_objects $in_net -filter "direction == output"]
    if {[llength $in_drv] != 1 || [llength [get_ports -quiet -of_objects $in_net]] != 0} {
      sl_fail "maj_check: input [get_full_name $pin] has [llength $in_drv] drivers"
      return
    }
    set drv_ref [get_property [get_cells -of_objects $in_drv] ref_name]
    if {![string match sl_rst_sync* $drv_ref]} {
      sl_fail "maj_check: input [get_full_name $pin] is driven by [get_full_name $in_drv] ($drv_ref), not a reset synchronizer"
      return
    }
    lappend found [get_full_name $in_drv]
    lappend desc "[get_name $pin]<-[get_full_name $in_drv]"
  }
  if {[llength $inputs] != 3 || [lsort $found] ne [lsort $drivers]} {
    sl_fail "maj_check: [get_full_name $cell] ($ref) inputs $desc, expected one each of $drivers"
    return
  }
  puts "maj_check: $net_name = [get_full_name $cell] ($ref) [join $desc { }] PASS"
}

proc sl_finish {} {
  puts ""
  if {[llength $sl_checks::failures] == 0} {
    puts "sta-checks: PASS"
    exit 0
  }
  puts "sta-checks: FAIL ([join $sl_checks::failures {; }])"
  exit 1
}
