# Timing constraints of rjec_top. ASAP7 times are in picoseconds.

current_design rjec_top

set clock_period 2083
set input_delay_max [expr {$clock_period * 0.25}]
set input_delay_min 20
set output_delay_max [expr {$clock_period * 0.25}]
set output_delay_min 20

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# The reset is released synchronously by the integrator's synchronizer and is
# not buffered before placement, so only data pins are timed from it.
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_ni"} {
    lappend data_inputs $port
  }
}

set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
set_false_path -from [get_ports rst_ni]
