# 96 MHz, one clock
set clk_period 10.417
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# PORT BUDGETS
# The links, the PHY handshake and the reset are registered at both ends, so each side gets
# a third of the period. APB is given the same budget.
set input_ports [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max [expr {$clk_period * 0.33}] $input_ports
set_input_delay -clock clk -min 0.2 $input_ports
set_output_delay -clock clk -max [expr {$clk_period * 0.33}] [all_outputs]
set_output_delay -clock clk -min 0.2 [all_outputs]

# PORT LOADS
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $input_ports
set_load 0.02 [all_outputs]
