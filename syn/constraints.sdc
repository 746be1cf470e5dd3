set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk_i]

set io_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk $io_inputs
set_input_delay -min [expr {0.02 * $clock_period}] -clock clk $io_inputs
set_output_delay -max [expr {0.2 * $clock_period}] -clock clk [all_outputs]
set_output_delay -min [expr {0.02 * $clock_period}] -clock clk [all_outputs]

# rst_ni is released through ddb_reset_sync, and paths from the synchronizer are timed at the hub, so the port itself is not timed
set_false_path -from [get_ports rst_ni]
