# LIBRARIES AND NETLIST
# Setup and recovery are read at WC, hold and removal at WC and BC.
define_corners WC BC
foreach lib $::env(CJ_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(CJ_BC_LIBS) {
  read_liberty -corner BC $lib
}
foreach lef $::env(CJ_LEFS) {
  read_lef $lef
}
read_verilog $::env(CJ_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(CJ_SDC)
source $::env(CJ_RC_TCL)

# The reset nets are buffered here like any other, so the release of reset
# at every flop is timed with recovery and removal checks.
set sta_recovery_removal_checks_enabled 1

set report_dir $::env(CJ_REPORT_DIR)
set max_fanout $::env(CJ_MAX_FANOUT)

# FLOORPLAN
initialize_floorplan -utilization $::env(CJ_UTILIZATION) -aspect_ratio 1 \
  -core_space 1 -site $::env(CJ_SITE)
set_dont_use $::env(CJ_DONT_USE)

# BUFFERING AND SIZING
# Nothing is placed, so no wire parasitics are estimated and every net is
# timed on pin loads alone. The fanout limit stands in for the wire load
# that a placed high-fanout net would carry.
set_max_fanout $max_fanout [current_design]
set cells_before [sta::network_leaf_instance_count]
repair_design -pre_placement
set cells_buffered [sta::network_leaf_instance_count]

if {$::env(CJ_REPAIR_TIMING)} {
  repair_timing -setup -skip_last_gasp -repair_tns $::env(CJ_TNS_PERCENT)
  set repair_note "repair_timing on $::env(CJ_TNS_PERCENT)% of failing endpoints"
} else {
  set repair_note "repair_design only"
}

write_db $report_dir/timing_wc.odb

# CELLS, AREA AND MACROS
set cells 0
set area 0.0
set macros [dict create]
foreach inst [get_cells -hierarchical *] {
  if {[get_property $inst is_hierarchical]} {
    continue
  }
  set lib_cell [get_property $inst liberty_cell]
  incr cells
  set area [expr {$area + [get_property $lib_cell area]}]
  set master [get_property $lib_cell name]
  if {[string match fake* $master]} {
    dict incr macros $master
  }
}

# PATH CAUSE
# Clocks are ideal, so the first arrival is the clock-to-output of the start
# register or macro, or the input delay of a start port.
proc path_cause {path_end max_fanout} {
  set start [get_property $path_end startpoint]
  set end [get_property $path_end endpoint]
  set start_port [get_property $start is_port]
  set points [get_property $path_end points]
  set levels 0
  set widest 0
  set launch [get_property [lindex $points 0] arrival]
  foreach point $points {
    set pin [get_property $point pin]
    if {[get_property $pin direction] ne "output" || [get_property $pin is_port]} {
      continue
    }
    incr levels
    set net [get_nets -quiet -of_objects $pin]
    if {[llength $net]} {
      set loads [llength [get_pins -quiet -of_objects $net -filter "direction==input"]]
      if {$loads > $widest} {
        set widest $loads
      }
    }
  }

  if {$start_port} {
    set start_macro 0
  } else {
    incr levels -1
    set start_macro [string match fake* [get_property [get_cells -of_objects $start] ref_name]]
  }

  if {$widest > $max_fanout} {
    set cause "unbuffered net"
  } elseif {$start_port && [get_property $end is_port]} {
    set cause "port to port"
  } elseif {$start_port} {
    set cause "input port delay"
  } elseif {[get_property $end is_port]} {
    set cause "output port delay"
  } elseif {$start_macro} {
    set cause "RAM clock-to-output"
  } else {
    set cause "logic depth"
  }
  return [format "%-20s %6d %7d %8.1f" $cause $levels $widest $launch]
}

# Bit indices of a register or port are folded, generate indices are kept.
proc fold_bits {name} {
  return [regsub -all {(\[[0-9]+\])+(\$|$)} $name {[]\2}]
}

proc point_owner {object} {
  if {[get_property $object is_port]} {
    return "port [get_full_name $object]"
  }
  return [get_full_name [get_cells -of_objects $object]]
}

# PORT DELAYS
# Every port other than a clock source must carry a minimum and a maximum
# delay. The check reads them back from the constraints as OpenSTA holds them.
write_sdc -no_timestamp $report_dir/timing_constraints.sdc
set delays [dict create]
set sdc_file [open $report_dir/timing_constraints.sdc r]
while {[gets $sdc_file line] >= 0} {
  if {[regexp {^set_(input|output)_delay .* -(min|max) .*\[get_ports \{(.*)\}\]$} $line -> kind bound port]} {
    dict set delays $port $bound 1
  }
}
close $sdc_file

set clock_sources {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_sources [get_full_name $source]
  }
}
set ports_missing {}
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {$name in $clock_sources} {
    continue
  }
  if {![dict exists $delays $name min] || ![dict exists $delays $name max]} {
    lappend ports_missing $name
  }
}

# SUMMARY
set summary [open $report_dir/timing_summary.rpt w]
puts $summary "unit                  $::env(DESIGN_NAME)"
puts $summary "rtl                   $::env(CJ_RTL_REV)"
puts $summary "cells                 $cells"
puts $summary "cells before repair   $cells_before"
puts $summary "cells after buffering $cells_buffered"
puts $summary "repair                $repair_note"
puts $summary [format "area (um2)            %.1f" $area]
set macro_list {}
foreach master [lsort [dict keys $macros]] {
  lappend macro_list "[dict get $macros $master] $master"
}
if {![llength $macro_list]} {
  set macro_list none
}
puts $summary "macros                [join $macro_list {, }]"
# find_timing_paths returns its paths group by group, and the asynchronous
# group comes first, so lists are sorted by slack before use.
proc by_slack {paths} {
  set keyed {}
  foreach path $paths {
    lappend keyed [list [get_property $path slack] $path]
  }
  set sorted {}
  foreach item [lsort -real -index 0 $keyed] {
    lappend sorted [lindex $item 1]
  }
  return $sorted
}

foreach clock {clk pclk} {
  if {[llength [get_clocks -quiet $clock]]} {
    set path [by_slack [find_timing_paths -path_delay max -group_path_count 1 -to [get_clocks $clock] -corner WC]]
    if {[llength $path]} {
      puts $summary [format "WNS %-17s %.1f ps" $clock [get_property [lindex $path 0] slack]]
    }
  }
}
puts $summary [format "WNS                   %.1f ps" [worst_slack -corner WC -max]]
puts $summary [format "TNS                   %.1f ps" [total_negative_slack -corner WC -max]]
puts $summary "failing endpoints     [sta::endpoint_violation_count max]"

# Recovery and removal are the asynchronous path group. A design with reset
# flops must have both, so a missing group is an error.
foreach {label flag corner} {"recovery WC" max WC "removal WC" min WC "removal BC" min BC} {
  set path [find_timing_paths -path_delay $flag -path_group asynchronous -group_path_count 1 -corner $corner]
  if {![llength $path]} {
    puts stderr "timing_wc: no $label path"
    exit 1
  }
  puts $summary [format "WNS %-17s %.1f ps" $label [get_property [lindex $path 0] slack]]
}
puts $summary [format "WNS %-17s %.1f ps" "hold BC" [worst_slack -corner BC -min]]
puts $summary "ports without min/max [llength $ports_missing] [lrange $ports_missing 0 9]"
puts $summary ""

# WORST PATHS BY START AND END INSTANCE
# Every output port counts as one end, so that a register feeding a wide
# output bus is listed once.
puts $summary [format "%10s  %-20s %6s %7s %8s  %s" "slack" "cause" "levels" "fanout" "launch" "start -> end"]
set seen [dict create]
foreach path [by_slack [find_timing_paths -path_delay max -group_path_count 20000 -slack_max 1e9]] {
  set start [point_owner [get_property $path startpoint]]
  set end [point_owner [get_property $path endpoint]]
  set key "[fold_bits $start] [fold_bits [regsub {^port .*} $end port]]"
  if {[dict exists $seen $key]} {
    continue
  }
  dict set seen $key 1
  puts $summary [format "%10.1f  %s  %s -> %s" [get_property $path slack] \
    [path_cause $path $max_fanout] $start $end]
  if {[dict size $seen] >= 10} {
    break
  }
}
close $summary

# FAILING PATHS BY GROUP
# One line per start instance and end module, with the worst endpoint's
# cause, so that every failing endpoint is counted in some line.
set groups [dict create]
set group_order {}
foreach path [by_slack [find_timing_paths -path_delay max -group_path_count 1000000 -slack_max 0]] {
  set start [point_owner [get_property $path startpoint]]
  set end [point_owner [get_property $path endpoint]]
  if {![string match "port *" $end]} {
    set slash [string last / $end]
    if {$slash > 0} {
      set end [string range $end 0 [expr {$slash - 1}]]
    } else {
      set end (top)
    }
  }
  set key "[fold_bits $start] -> [fold_bits $end]"
  if {[dict exists $groups $key]} {
    dict incr groups $key
    continue
  }
  dict set groups $key 1
  lappend group_order [list $key [get_property $path slack] [path_cause $path $max_fanout]]
}
set failing_report [open $report_dir/timing_failing.rpt w]
puts $failing_report [format "%10s %9s  %-20s %6s %7s %8s  %s" "slack" "endpoints" "cause" "levels" "fanout" "launch" "start -> end module"]
foreach group $group_order {
  lassign $group key slack cause
  puts $failing_report [format "%10.1f %9d  %s  %s" $slack [dict get $groups $key] $cause $key]
}
close $failing_report

# DETAIL
report_checks -path_delay max -group_path_count 10 -fields {fanout cap slew} -digits 1 > $report_dir/timing_paths.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $report_dir/timing_drv.rpt
check_setup -verbose > $report_dir/timing_check_setup.rpt
