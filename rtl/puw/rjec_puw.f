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
rjec_puw_pass.sv
rjec_puw_out.sv
rjec_puw_regs.sv
rjec_puw_top.sv
