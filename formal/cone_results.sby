[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top rjec_cone_results_fv rjec_cand_pkg.sv rjec_cone_pkg.sv rjec_delay.sv rjec_crc64.sv rjec_cone_results.sv rjec_cone_jet_out.sv rjec_cone_tau_out.sv rjec_cone_results_ref.sv rjec_cone_jet_out_ref.sv rjec_cone_tau_out_ref.sv rjec_cone_results_fv.sv
prep -top rjec_cone_results_fv

[files]
../rtl/rjec_assert.svh
../rtl/rjec_delay.sv
../rtl/rjec_crc64.sv
../rtl/rjec_cand_pkg.sv
../rtl/cone/rjec_cone_pkg.sv
../rtl/cone/rjec_cone_results.sv
../rtl/cone/rjec_cone_jet_out.sv
../rtl/cone/rjec_cone_tau_out.sv
rjec_cone_results_ref.sv
rjec_cone_jet_out_ref.sv
rjec_cone_tau_out_ref.sv
rjec_cone_results_fv.sv
