# Clock and port constraints

# Clock
# ASAP7 in the layout flow is timed in picoseconds: 2222 ps is 450 MHz.
set clk_period 2222
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets
set input_delay_max [expr {0.2 * $clk_period}]
set input_delay_min [expr {0.05 * $clk_period}]
set output_delay_max [expr {0.2 * $clk_period}]
set output_delay_min [expr {0.0 * $clk_period}]

# Data inputs
# rst_n is left out: before placement only data pins are timed, because the
# reset tree is not buffered until then.
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports -quiet rst_n]]
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs

# Outputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
