+incdir+../rtl
rjec_cone_results_ref.sv
rjec_cone_results_sva.sv
rjec_cone_results_inputs_sva.sv
rjec_cone_jet_out_ref.sv
rjec_cone_jet_out_sva.sv
rjec_cone_tau_out_ref.sv
rjec_cone_tau_out_sva.sv
