current_design sfh_top

set clk_period 2560

create_clock -name clk -period $clk_period [get_ports clk]

# rst_n is asynchronous to clk and only reaches the reset synchronizer, so its paths are not timed
set_false_path -from [get_ports rst_n]

# data ports
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}

set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $data_inputs
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $data_inputs
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]
