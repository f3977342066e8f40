# CLOCKS
set clk_period 1739
set pclk_period 10000

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

set has_apb [llength [get_ports -quiet pclk]]

if {$has_apb} {
  create_clock -name pclk -period $pclk_period [get_ports pclk]
  set_clock_uncertainty -setup 100 [get_clocks pclk]
  set_clock_uncertainty -hold 10 [get_clocks pclk]
}

# PORT GROUPS
set clock_ports [get_ports -quiet {clk pclk}]
set reset_ports [get_ports -quiet {rst_n presetn}]
set apb_inputs [get_ports -quiet {psel penable pwrite paddr* pwdata* pstrb* pprot*}]
set apb_outputs [get_ports -quiet {pready prdata* pslverr}]

# Resets at the top level only clear the two cj_rst_sync pipes, which release
# them on their own clock, so those ports are false paths there. They still
# get port delays so that every port carries both a minimum and a maximum. A
# unit built alone gets its resets from those pipes, and there they are timed
# on their own clock like any other input.
set apb_inputs [concat $apb_inputs [get_ports -quiet presetn]]
set core_inputs [delete_from_list [all_inputs] [concat $clock_ports $apb_inputs]]
if {$::env(DESIGN_NAME) eq "cj_roe_top"} {
  set_false_path -from $reset_ports
}
set core_outputs [delete_from_list [all_outputs] $apb_outputs]

# PORT BUDGETS
# A third of the period is left to the framer, MAC and servo logic on the far
# side of every port, and a small minimum covers their hold.
set io_max_ratio 0.3
set in_min 40
set out_min -20

set clk_io_max [expr {$io_max_ratio * $clk_period}]
set_input_delay -clock clk -max $clk_io_max $core_inputs
set_input_delay -clock clk -min $in_min $core_inputs
set_output_delay -clock clk -max $clk_io_max $core_outputs
set_output_delay -clock clk -min $out_min $core_outputs

if {$has_apb} {
  set pclk_io_max [expr {$io_max_ratio * $pclk_period}]
  set_input_delay -clock pclk -max $pclk_io_max $apb_inputs
  set_input_delay -clock pclk -min $in_min $apb_inputs
  set_output_delay -clock pclk -max $pclk_io_max $apb_outputs
  set_output_delay -clock pclk -min $out_min $apb_outputs
}

# APB BRIDGE
# The two clocks meet only in the bridge of cj_reg. The inputs of its
# synchronizers and the clear of u_apb_alive are false paths. The request
# payload and the answer cross without synchronizers while the handshake holds
# them stable, and must arrive within one clk period. OpenSTA has no
# -datapath_only, so clock latency is ignored and hold is not checked on those
# paths. Any other path between the clocks is timed as if the clocks were
# related, so that a new crossing shows up as a violation.
if {$has_apb} {
  set bridge_path ""
  set bridge_required 0
  if {$::env(DESIGN_NAME) eq "cj_reg"} {
    set bridge_required 1
  } elseif {$::env(DESIGN_NAME) eq "cj_roe_top"} {
    set bridge_path "u_reg/"
    set bridge_reg [get_cells -quiet u_reg]
    if {[llength $bridge_reg] && ![get_property $bridge_reg is_hierarchical]} {
      puts "Warning: u_reg is a black box, the APB bridge is not constrained"
    } else {
      set bridge_required 1
    }
  }

  # Each argument lists the names that one register can take. Small modules
  # are flattened into their parent, so a level may be joined by a dot instead
  # of a slash, and yosys may name a flop after the port that it drives.
  proc bridge_cells {args} {
    global bridge_path bridge_required
    set cells {}
    foreach names $args {
      set found {}
      foreach name $names {
        set full $bridge_path$name
        set variants [list $full $bridge_path[string map {/ .} $name] [string map {/ .} $full]]
        foreach variant [lsort -unique $variants] {
          set found [concat $found [get_cells -quiet $variant]]
        }
      }
      if {$bridge_required && [llength $found] == 0} {
        error "constraint.sdc: no cell matches $bridge_path$names"
      }
      set cells [concat $cells $found]
    }
    return $cells
  }

  set bridge_req_sync [bridge_cells {u_req_sync/sync_meta*}]
  set bridge_core_sync [bridge_cells {u_apb/u_core_sync/sync_meta*}]
  set bridge_alive [bridge_cells {u_apb_alive/*}]
  set bridge_payload [bridge_cells {u_apb/apb_write_q* u_apb/apb_req_write*} \
                        {u_apb/apb_addr_q* u_apb/apb_req_addr*} \
                        {u_apb/apb_wdata_q* u_apb/apb_req_wdata*}]
  set bridge_payload_copy [bridge_cells eng_write* eng_addr* eng_wdata*]
  set bridge_answer [bridge_cells eng_rdata* eng_err*]
  set bridge_answer_copy [bridge_cells u_apb/apb_rdata_q* u_apb/apb_err_q*]
  puts "APB bridge: [llength $bridge_payload] payload and [llength $bridge_answer] answer flops"

  if {[llength $bridge_req_sync]} {
    set_false_path -from [get_clocks pclk] -to $bridge_req_sync
  }
  if {[llength $bridge_core_sync]} {
    set_false_path -from [get_clocks clk] -to $bridge_core_sync
  }
  if {[llength $bridge_alive]} {
    set_false_path -from [get_clocks pclk] -to $bridge_alive
  }
  if {[llength $bridge_payload] && [llength $bridge_payload_copy]} {
    set_max_delay -ignore_clock_latency $clk_period -from $bridge_payload -to $bridge_payload_copy
    set_false_path -hold -from $bridge_payload -to $bridge_payload_copy
  }
  if {[llength $bridge_answer] && [llength $bridge_answer_copy]} {
    set_max_delay -ignore_clock_latency $clk_period -from $bridge_answer -to $bridge_answer_copy
    set_false_path -hold -from $bridge_answer -to $bridge_answer_copy
  }
}

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] $clock_ports]
set_load 3.9 [all_outputs]
