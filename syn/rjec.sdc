current_design rjec_top

source [file join $::env(RJEC_SYN_DIR) rjec_timing.sdc]
