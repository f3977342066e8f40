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

  # The APB side reaches the core only through the register block's
  # synchronizers, so the two clocks are never timed against each other.
  set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks pclk]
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

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] $clock_ports]
set_load 3.9 [all_outputs]
