# The constraints name no design, so they also serve a unit of the menu unit
# synthesized on its own.
source [file join $::env(RJEC_SYN_DIR) rjec_timing.sdc]
