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

# Inputs
# rst_n is timed as a synchronous input because every unit takes it from the
# reset synchronizer of its chip, so its recovery and removal checks hold.
set inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk $inputs
set_input_delay -min $input_delay_min -clock clk $inputs

# Outputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
