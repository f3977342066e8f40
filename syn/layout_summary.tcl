# Reads the results of a finished layout of one unit and writes its summary.
# Any missing file, metric or corner is an error, and then no summary is
# written, so that make stops on it. A layout that misses a requirement gets
# its summary and a nonzero exit.

source $::env(SCRIPTS_DIR)/load.tcl

set unit $::env(DESIGN_NAME)
set results $::env(RESULTS_DIR)
set reports $::env(REPORTS_DIR)
set logs $::env(CJ_FLOW_LOGS)
set summary_file $::env(CJ_SUMMARY)
set constraints_file [file rootname $summary_file]_constraints.sdc
file delete -force $summary_file $constraints_file

proc need_file {path} {
  if {![file exists $path]} {
    puts stderr "layout_summary: missing $path"
    exit 1
  }
  return $path
}

# Metrics are flat JSON objects of the flow, read as text
proc read_metric {json_path name} {
  set handle [open [need_file $json_path] r]
  set text [read $handle]
  close $handle
  if {![regexp "\"$name\"\\s*:\\s*(\[-+0-9.eE\]+)" $text -> value]} {
    puts stderr "layout_summary: no $name in $json_path"
    exit 1
  }
  return $value
}

proc need_section {report_path title} {
  set handle [open [need_file $report_path] r]
  set text [read $handle]
  close $handle
  if {[string first $title $text] < 0} {
    puts stderr "layout_summary: no section '$title' in $report_path"
    exit 1
  }
}

# FLOW REPORTS
set final_json $logs/6_report.json
set route_json $logs/5_2_route.json
need_section $reports/6_finish.rpt "finish report_tns"
need_section $reports/6_finish.rpt "finish report_worst_slack"

set cells [read_metric $final_json finish__design__instance__count]
set area [read_metric $final_json finish__design__instance__area]
set macro_count [read_metric $final_json finish__design__instance__count__macros]
set flow_setup_ws [read_metric $final_json finish__timing__setup__ws]
set flow_hold_ws [read_metric $final_json finish__timing__hold__ws]
set nets [read_metric $route_json detailedroute__route__net]
set drc [read_metric $route_json detailedroute__route__drc_errors]
if {$drc > 0} {
  need_file $reports/5_route_drc.rpt
}

# TIMING BY CORNER
# The routed design is timed as the final report of the flow times it, with
# propagated clocks and the extracted parasitics.
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 1
if {[env_var_exists_and_non_empty RCX_RULES]} {
  read_spef [need_file $results/6_final.spef]
} else {
  estimate_parasitics -global_routing
}

# ROUTING
# A net with two or more pins and no wire in the final database is unrouted.
set block [ord::get_db_block]
set signal_nets 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
if {$signal_nets == 0} {
  puts stderr "layout_summary: no signal net in 6_final.odb"
  exit 1
}

# PORT DELAYS
# Every port other than a clock source must carry a minimum and a maximum
# delay, read back from the constraints as OpenSTA holds them.
write_sdc -no_timestamp $constraints_file
set delays [dict create]
set sdc_handle [open $constraints_file r]
while {[gets $sdc_handle line] >= 0} {
  if {[regexp {^set_(input|output)_delay .* -(min|max) .*\[get_ports \{(.*)\}\]$} $line -> kind bound port]} {
    dict set delays $port $bound 1
  }
}
close $sdc_handle
set clock_sources {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_sources [get_full_name $source]
  }
}

# The power grid adds the supply ports, which carry no delays
set supply_ports {}
foreach bterm [$block getBTerms] {
  if {[$bterm getSigType] in {POWER GROUND}} {
    lappend supply_ports [$bterm getName]
  }
}
set port_count 0
set ports_missing {}
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {$name in $clock_sources || $name in $supply_ports} {
    continue
  }
  incr port_count
  if {![dict exists $delays $name min] || ![dict exists $delays $name max]} {
    lappend ports_missing $name
  }
}
if {$port_count == 0} {
  puts stderr "layout_summary: no port delay read from $constraints_file"
  exit 1
}

set macro_masters [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    dict incr macro_masters [$master getName]
  }
}
set macro_list {}
foreach master [lsort [dict keys $macro_masters]] {
  lappend macro_list "[dict get $macro_masters $master] $master"
}
if {![llength $macro_list]} {
  set macro_list none
}

set corner_lines {}
set negative_slack {}
foreach corner {WC BC} {
  if {[lsearch -exact $::env(CORNERS) $corner] < 0} {
    puts stderr "layout_summary: corner $corner is not in CORNERS ($::env(CORNERS))"
    exit 1
  }
  foreach {check flag} {setup -max hold -min} {
    set wns [worst_slack -corner $corner $flag]
    set tns [total_negative_slack -corner $corner $flag]
    if {![string is double -strict $wns] || ![string is double -strict $tns]} {
      puts stderr "layout_summary: no $check slack at $corner"
      exit 1
    }
    if {$wns < 0} {
      lappend negative_slack "$check $corner"
    }
    lappend corner_lines [format "%-5s %-26s %10.1f ps" $check "WNS $corner" $wns]
    lappend corner_lines [format "%-5s %-26s %10.1f ps" $check "TNS $corner" $tns]
  }

  # The release of reset at the flops, a part of the figures above, on its own
  foreach {check flag} {recovery max removal min} {
    set path [find_timing_paths -path_delay $flag -path_group asynchronous -group_path_count 1 -corner $corner]
    if {![llength $path]} {
      puts stderr "layout_summary: no $check path at $corner"
      exit 1
    }
    set wns [get_property [lindex $path 0] slack]
    if {$wns < 0} {
      lappend negative_slack "$check $corner"
    }
    lappend corner_lines [format "%-8s %-23s %10.1f ps" $check "WNS $corner" $wns]
  }
}

# REQUIREMENTS
set failed {}
if {[llength $unrouted]} {
  lappend failed "[llength $unrouted] unrouted nets"
}
if {$drc > 0} {
  lappend failed "$drc router DRC violations"
}
foreach item $negative_slack {
  lappend failed "negative $item slack"
}
if {[llength $ports_missing]} {
  lappend failed "[llength $ports_missing] ports without both port delays"
}

# SUMMARY
set out [open $summary_file w]
puts $out "unit                             $unit"
puts $out "cells                            $cells"
puts $out [format "area (um2)                       %.1f" $area]
puts $out "macros                           $macro_count ([join $macro_list {, }])"
foreach line $corner_lines {
  puts $out $line
}
puts $out [format "flow worst setup, hold           %.1f ps, %.1f ps" $flow_setup_ws $flow_hold_ws]
puts $out "routed nets (router)             $nets"
puts $out "signal nets, unrouted            $signal_nets, [llength $unrouted] [lrange $unrouted 0 9]"
puts $out "router DRC violations            $drc"
puts $out "ports with min and max delay     [expr {$port_count - [llength $ports_missing]}] of $port_count [lrange $ports_missing 0 9]"
if {[llength $failed]} {
  puts $out "result                           FAIL ([join $failed {, }])"
} else {
  puts $out "result                           PASS"
}
close $out

if {[llength $failed]} {
  puts stderr "layout_summary: [join $failed {, }]"
  exit 2
}
