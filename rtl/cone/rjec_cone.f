+incdir+..
../rjec_delay.sv
../rjec_crc64.sv
../rjec_cand_pkg.sv
../rjec_cand_framer.sv
../rjec_dr2.sv
../rjec_apb_access.sv
../rjec_fault_counters.sv
rjec_cone_pkg.sv
rjec_cone_sorter.sv
rjec_cone_seed_loop.sv
rjec_cone_jet_engine.sv
rjec_cone_tau_engine.sv
rjec_cone_sums.sv
rjec_cone_search.sv
rjec_cone_results.sv
rjec_cone_jet_out.sv
rjec_cone_tau_out.sv
rjec_cone_regs.sv
rjec_cone_top.sv
