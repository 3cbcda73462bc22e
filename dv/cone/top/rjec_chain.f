-F ../../../rtl/rjec.f
+incdir+../../../rtl/cone
../../../rtl/rjec_cand_pkg.sv
../../../rtl/rjec_cand_framer.sv
../../../rtl/rjec_dr2.sv
../../../rtl/rjec_apb_access.sv
../../../rtl/rjec_fault_counters.sv
../../../rtl/cone/rjec_cone_pkg.sv
../../../rtl/cone/rjec_cone_sorter.sv
../../../rtl/cone/rjec_cone_seed_loop.sv
../../../rtl/cone/rjec_cone_jet_engine.sv
../../../rtl/cone/rjec_cone_tau_engine.sv
../../../rtl/cone/rjec_cone_sums.sv
../../../rtl/cone/rjec_cone_search.sv
../../../rtl/cone/rjec_cone_results.sv
../../../rtl/cone/rjec_cone_jet_out.sv
../../../rtl/cone/rjec_cone_tau_out.sv
../../../rtl/cone/rjec_cone_regs.sv
../../../rtl/cone/rjec_cone_top.sv
rjec_chain_tb.sv
