+incdir+.
rjec_pkg.sv
rjec_delay.sv
rjec_beat_delay.sv
rjec_ram_sp.sv
rjec_crc64.sv
rjec_framer.sv
rjec_bin_search.sv
rjec_pileup.sv
rjec_mantissa_rom.sv
rjec_logpt.sv
rjec_horner.sv
rjec_residual.sv
rjec_apply.sv
rjec_sorter.sv
rjec_trig_rom.sv
rjec_sums.sv
rjec_regs.sv
rjec_top.sv
