+incdir+..
../rjec_delay.sv
../rjec_crc64.sv
../rjec_cand_pkg.sv
../rjec_cand_framer.sv
../rjec_apb_access.sv
../rjec_fault_counters.sv
../rjec_ram_1r1w.sv
rjec_tag_pkg.sv
rjec_tag_front.sv
rjec_tag_lane.sv
rjec_tag_leaf_sum.sv
rjec_tag_forest.sv
rjec_tag_release.sv
rjec_tag_out.sv
rjec_tag_regs.sv
rjec_tag_top.sv
