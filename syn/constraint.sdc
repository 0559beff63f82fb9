set clk_period 2560

create_clock -name clk -period $clk_period [get_ports clk]

# ports
# Inputs may change at the clock edge because the output minimum of the driving unit is 0 ps.
set inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $inputs
set_input_delay -clock clk -min 0 $inputs
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]

# rst_n of the block is asynchronous and only reaches the reset synchronizer, so it is not timed.
# The rst_n of a unit comes from that synchronizer and is timed to the recovery and removal checks.
# Its data budget encloses the block's figures, 284.4 ps latest and 105.9 ps earliest arrival.
if {$::env(DESIGN_NAME) eq "sfh_top"} {
  set_false_path -from [get_ports rst_n]
}
