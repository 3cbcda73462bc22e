# Times are in picoseconds. Nothing here names a design, so a unit of the
# weighting unit can be synthesized alone with the same file.
set clock_period 2083

# Ports get a quarter of the period for the logic beyond them, and a
# register's clock-to-output as the early bound.
set port_delay_max [expr {$clock_period * 0.25}]
set port_delay_min 20

# CLOCK
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# PORTS
# The reset is released synchronously to clk_i and is timed as a data input.
set inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay -max $port_delay_max -clock clk $inputs
set_input_delay -min $port_delay_min -clock clk $inputs
set_output_delay -max $port_delay_max -clock clk [all_outputs]
set_output_delay -min $port_delay_min -clock clk [all_outputs]
