+incdir+..
../rjec_delay.sv
../rjec_crc64.sv
../rjec_cand_pkg.sv
../rjec_cand_framer.sv
../rjec_dr2.sv
../rjec_apb_access.sv
../rjec_fault_counters.sv
rjec_puw_pkg.sv
rjec_puw_front.sv
rjec_puw_vertex.sv
rjec_puw_decide.sv
rjec_puw_g_rom.sv
rjec_puw_log_rom.sv
rjec_puw_sigmoid_rom.sv
rjec_puw_activity.sv
rjec_puw_weight.sv
rjec_puw_pass.sv
rjec_puw_out.sv
rjec_puw_regs.sv
rjec_puw_top.sv
