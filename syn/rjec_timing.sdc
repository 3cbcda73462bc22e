# Times are in picoseconds
set clock_period 2083

# Expected delay of the clock tree at the slow corner
set tree_latency 250

# Port budgets, the same for the neighbours on both sides
set port_delay_max [expr {$clock_period * 0.25}]
set port_delay_min 20

# Synthesis and placement read the block's constraints once. The flow reads
# them again before the clock tree is built (cts_constraints.tcl sets
# tree_stage), when the reset net has been buffered. From then on the ports
# are timed from port_register, a clock pin that the block's file may set.
set tree_stage [info exists ::tree_stage]

# PORT REFERENCE
# Without one from the block, the ports are timed from the clock pin of the
# register behind apb_pready_o. The timer traces it back from the port, so
# the constraints depend on no instance name, and they stop unless the trace
# ends at exactly one register.
if {$tree_stage && ![info exists port_register]} {
  set port_register {}
  foreach pin [get_fanin -to [get_ports apb_pready_o] -startpoints_only -flat] {
    if {[get_property $pin is_register_clock]} {
      lappend port_register $pin
    }
  }
  if {[llength $port_register] != 1} {
    error "apb_pready_o is not driven by exactly one register to time the ports from"
  }
}

# CLOCKS
create_clock -name clk -period $clock_period [get_ports clk_i]
create_clock -name clk_ports -period $clock_period

# Until the tree is built clk is ideal, so it is given the tree's delay. The
# flow propagates it once the tree stands.
set_clock_latency $tree_latency [get_clocks clk]

# The neighbours' registers sit behind a tree like ours. Their virtual clock
# carries the tree's delay as source latency, because a network latency on a
# virtual clock is dropped when the flow propagates the clocks.
set_clock_latency -source $tree_latency [get_clocks clk_ports]

# UNCERTAINTY
# Setup covers cycle jitter and the error of the tree and wire estimates.
# Hold is a check at one edge, where jitter does not count, and the skew is in
# the propagated clock, so it keeps only the wire and crosstalk error left
# after routing. Hold repair aims 20 ps past it (HOLD_SLACK_MARGIN).
set_clock_uncertainty -setup 50 [get_clocks {clk clk_ports}]
set_clock_uncertainty -hold 5 [get_clocks {clk clk_ports}]

# PORTS
# From the tree on, ports count from clk at port_register, which stands for a
# neighbour's register and follows the tree at each corner. The virtual clock
# has one latency for both corners, and a range that covers the slow and the
# fast tree made the fast corner's output hold checks some 200 ps too strict.
if {$tree_stage} {
  set port_clock [list -clock clk -reference_pin $port_register]
  unset_input_delay -clock clk_ports [all_inputs -no_clocks]
  unset_output_delay -clock clk_ports [all_outputs]
} else {
  set port_clock [list -clock clk_ports]
}

set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_ni"} {
    lappend data_inputs $port
  }
}

set_input_delay -max $port_delay_max {*}$port_clock $data_inputs
set_input_delay -min $port_delay_min {*}$port_clock $data_inputs
set_output_delay -max $port_delay_max {*}$port_clock [all_outputs]
set_output_delay -min $port_delay_min {*}$port_clock [all_outputs]

# RESET
# rst_ni comes from the integrator's synchronizer, a register on clk_i like
# the sources of the data inputs, and reaches every control register. Its net
# is buffered only at placement, so until then it is a false path.
if {$tree_stage} {
  unset_path_exceptions -from [get_ports rst_ni]
  set_input_delay -max $port_delay_max {*}$port_clock [get_ports rst_ni]
  set_input_delay -min $port_delay_min {*}$port_clock [get_ports rst_ni]
} else {
  set_false_path -from [get_ports rst_ni]
}
