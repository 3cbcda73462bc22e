+incdir+../rtl
rjec_cone_results_ref.sv
rjec_cone_results_sva.sv
rjec_cone_results_inputs_sva.sv
rjec_cone_jet_out_ref.sv
rjec_cone_jet_out_sva.sv
rjec_cone_tau_out_ref.sv
rjec_cone_tau_out_sva.sv
rjec_dr2_ref.sv
rjec_dr2_sva.sv
rjec_cone_jet_engine_ref.sv
rjec_cone_jet_engine_sva.sv
rjec_cone_tau_engine_ref.sv
rjec_cone_tau_engine_sva.sv
rjec_cone_search_inputs_sva.sv
rjec_cone_sorter_ref.sv
rjec_cone_sorter_sva.sv
