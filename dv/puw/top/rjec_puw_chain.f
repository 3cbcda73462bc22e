-F ../../../rtl/rjec.f
+incdir+../../../rtl/cone
+incdir+../../../rtl/puw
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
../../../rtl/puw/rjec_puw_pkg.sv
../../../rtl/puw/rjec_puw_front.sv
../../../rtl/puw/rjec_puw_vertex.sv
../../../rtl/puw/rjec_puw_decide.sv
../../../rtl/puw/rjec_puw_g_rom.sv
../../../rtl/puw/rjec_puw_log_rom.sv
../../../rtl/puw/rjec_puw_sigmoid_rom.sv
../../../rtl/puw/rjec_puw_activity.sv
../../../rtl/puw/rjec_puw_weight.sv
../../../rtl/puw/rjec_puw_pass.sv
../../../rtl/puw/rjec_puw_out.sv
../../../rtl/puw/rjec_puw_regs.sv
../../../rtl/puw/rjec_puw_top.sv
rjec_puw_chain_tb.sv
-F ../../../formal/puw_sva.f
