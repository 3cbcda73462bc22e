# The constraints name no design, so they also serve a unit of the cone finder
# synthesized on its own.

# PORT REFERENCE
# From the clock tree on, the ports are timed from the clock pin of the
# register behind apb_pready_o. The timer traces it back from the port, so
# the constraints depend on no instance name, and they stop unless the trace
# ends at exactly one register.
if {[info exists ::tree_stage]} {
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

source [file join $::env(RJEC_SYN_DIR) rjec_timing.sdc]
