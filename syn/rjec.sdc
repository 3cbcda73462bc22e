current_design rjec_top

# PORT REFERENCE
# From the clock tree on, the ports are timed from the clock pin of the APB
# slave's setup register. The pin is found by its synthesized name, so the
# constraints stop unless exactly one pin matches.
if {[info exists ::tree_stage]} {
  set port_register [get_pins -quiet {u_regs.setup_q*/CLK}]
  if {[llength $port_register] != 1} {
    error "no single clock pin of u_regs.setup_q to time the ports from"
  }
}

source [file join $::env(RJEC_SYN_DIR) rjec_timing.sdc]
