# LIBRARIES AND NETLIST
foreach lib $::env(CJ_WC_LIBS) {
  read_liberty $lib
}
read_verilog $::env(CJ_NETLIST)
link_design cj_roe_top
read_sdc $::env(CJ_SDC)

# As in sta_wc.tcl, recovery and removal are read after buffering
set sta_recovery_removal_checks_enabled 0

set report_dir $::env(CJ_REPORT_DIR)

# UNITS
# A unit whose netlist is missing stays a black box, and its pins start and
# end no timed path.
set kinds [dict create]
foreach inst [get_cells *] {
  set name [get_full_name $inst]
  if {[get_property $inst is_hierarchical]} {
    dict set kinds $name "[get_property $inst ref_name]"
  } elseif {[get_property $inst liberty_cell] in {{} NULL}} {
    dict set kinds $name "[get_property $inst ref_name], black box"
  }
}

set cells [dict create]
set area [dict create]
set macros [dict create]
foreach inst [get_cells -hierarchical *] {
  if {[get_property $inst is_hierarchical]} {
    continue
  }
  set lib_cell [get_property $inst liberty_cell]
  if {$lib_cell in {{} NULL}} {
    continue
  }
  set unit [lindex [split [get_full_name $inst] /] 0]
  if {![dict exists $kinds $unit]} {
    set unit (top)
  }
  dict incr cells $unit
  if {![dict exists $area $unit]} {
    dict set area $unit 0.0
  }
  dict set area $unit [expr {[dict get $area $unit] + [get_property $lib_cell area]}]
  set master [get_property $lib_cell name]
  if {[string match fake* $master]} {
    dict lappend macros $unit $master
  }
}

# Worst setup slack of the endpoints inside each unit
set unit_wns [dict create]
set endpoints 0
foreach path_end [find_timing_paths -path_delay max -group_path_count 100000000 \
                    -endpoint_path_count 1 -unique_paths_to_endpoint] {
  incr endpoints
  set pin [get_property $path_end endpoint]
  set unit [lindex [split [get_full_name $pin] /] 0]
  if {![dict exists $kinds $unit]} {
    set unit (top)
  }
  set slack [get_property $path_end slack]
  if {![dict exists $unit_wns $unit] || $slack < [dict get $unit_wns $unit]} {
    dict set unit_wns $unit $slack
  }
}

# SUMMARY
set summary [open $report_dir/hier_summary.rpt w]
puts $summary [format "%-16s %-28s %10s %12s %10s  %s" instance module cells "area (um2)" "WNS (ps)" macros]
set total_cells 0
set total_area 0.0
set units [lsort -unique [concat [dict keys $kinds] [dict keys $cells] [dict keys $unit_wns]]]
foreach unit $units {
  set kind [expr {[dict exists $kinds $unit] ? [dict get $kinds $unit] : "-"}]
  set count [expr {[dict exists $cells $unit] ? [dict get $cells $unit] : 0}]
  set unit_area [expr {[dict exists $area $unit] ? [dict get $area $unit] : 0.0}]
  set wns [expr {[dict exists $unit_wns $unit] ? [format %.1f [dict get $unit_wns $unit]] : "none"}]
  set macro_list {}
  if {[dict exists $macros $unit]} {
    set unit_macros [dict get $macros $unit]
    foreach master [lsort -unique $unit_macros] {
      lappend macro_list "[llength [lsearch -all -exact $unit_macros $master]] $master"
    }
  }
  incr total_cells $count
  set total_area [expr {$total_area + $unit_area}]
  puts $summary [format "%-16s %-28s %10d %12.1f %10s  %s" $unit $kind $count $unit_area $wns \
                   [expr {[llength $macro_list] ? [join $macro_list {, }] : "none"}]]
}
puts $summary [format "%-16s %-28s %10d %12.1f %10.1f" block cj_roe_top $total_cells $total_area [worst_slack -max]]
puts $summary [format "TNS %.1f ps, failing endpoints %d of %d timed" [total_negative_slack -max] \
                 [sta::endpoint_violation_count max] $endpoints]
close $summary

report_checks -path_delay max -group_path_count 10 -fields {fanout cap slew} -digits 1 > $report_dir/hier_paths.rpt
