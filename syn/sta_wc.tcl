# LIBRARIES AND NETLIST
foreach lib $::env(CJ_WC_LIBS) {
  read_liberty $lib
}
read_verilog $::env(CJ_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(CJ_SDC)

# The reset nets of this netlist are not buffered yet, so recovery and
# removal are read after buffering (timing_wc.tcl) and on each layout.
set sta_recovery_removal_checks_enabled 0

set report_dir $::env(CJ_REPORT_DIR)

# SUMMARY
set summary [open $report_dir/wc_summary.rpt w]
puts $summary "$::env(DESIGN_NAME)"
foreach clock {clk pclk} {
  if {[llength [get_clocks -quiet $clock]]} {
    # One path comes back per path group, and the APB bridge maximum delays
    # form a group of their own, so the worst of them is taken
    set paths [find_timing_paths -path_delay max -group_path_count 1 -to [get_clocks $clock]]
    if {[llength $paths]} {
      set slack [get_property [lindex $paths 0] slack]
      foreach path $paths {
        set slack [expr {min($slack, [get_property $path slack])}]
      }
      puts $summary [format "  worst setup slack %-5s %10.1f ps" $clock $slack]
    }
  }
}
puts $summary [format "  worst setup slack all   %10.1f ps" [worst_slack -max]]
puts $summary [format "  total negative slack    %10.1f ps" [total_negative_slack -max]]
puts $summary [format "  failing endpoints       %10d" [llength [find_timing_paths -path_delay max -group_path_count 100000 -slack_max 0]]]
close $summary

# PATHS
report_checks -path_delay max -group_path_count 10 -format end > $report_dir/wc_setup_end.rpt
report_checks -path_delay max -group_path_count 10 -fields {fanout cap slew} -digits 1 > $report_dir/wc_setup_paths.rpt
report_checks -path_delay min -group_path_count 10 -format end > $report_dir/wc_hold_end.rpt

# WORST PATHS BY START AND END INSTANCE
# Wide buses give many paths of one slack between the same two registers,
# so only the worst path of each bus pair is listed.
set worst [open $report_dir/wc_worst_paths.rpt w]
set seen [dict create]
foreach path [find_timing_paths -path_delay max -group_path_count 5000 -slack_max 1e9] {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  set key [regsub -all {\[[0-9]+\]} "[file dirname $start] [file dirname $end]" {}]
  if {[dict exists $seen $key]} {
    continue
  }
  dict set seen $key 1
  puts $worst [format "%10.1f  %s -> %s" [get_property $path slack] $start $end]
  if {[dict size $seen] >= 10} {
    break
  }
}
close $worst

# AREA BY TOP-LEVEL UNIT
set unit_cells [dict create]
set unit_area [dict create]
foreach inst [get_cells -hierarchical *] {
  if {[get_property $inst is_hierarchical]} {
    continue
  }
  set lib_cell [get_property $inst liberty_cell]
  set unit [lindex [split [get_full_name $inst] /] 0]
  if {$unit eq [get_full_name $inst]} {
    set unit (top)
  }
  dict incr unit_cells $unit
  if {![dict exists $unit_area $unit]} {
    dict set unit_area $unit 0.0
  }
  dict set unit_area $unit [expr {[dict get $unit_area $unit] + [get_property $lib_cell area]}]
}

set area_report [open $report_dir/unit_area.rpt w]
set total_cells 0
set total_area 0.0
puts $area_report [format "%-28s %10s %14s" unit cells "area (um2)"]
foreach unit [lsort [dict keys $unit_cells]] {
  set cells [dict get $unit_cells $unit]
  set area [dict get $unit_area $unit]
  incr total_cells $cells
  set total_area [expr {$total_area + $area}]
  puts $area_report [format "%-28s %10d %14.1f" $unit $cells $area]
}
puts $area_report [format "%-28s %10d %14.1f" total $total_cells $total_area]
close $area_report
