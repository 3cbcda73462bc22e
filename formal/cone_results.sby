[tasks]
prove
cover
cover_records

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12
cover_records: mode cover
cover_records: depth 80
cover_records: skip 79

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
cover_records: smtbmc yices

[script]
prove: read_slang -D FORMAL --top rjec_cone_results_fv rjec_cand_pkg.sv rjec_cone_pkg.sv rjec_delay.sv rjec_crc64.sv rjec_cone_results.sv rjec_cone_jet_out.sv rjec_cone_tau_out.sv rjec_cone_results_ref.sv rjec_cone_jet_out_ref.sv rjec_cone_tau_out_ref.sv rjec_cone_results_fv.sv
cover: read_slang -D FORMAL --top rjec_cone_results_fv rjec_cand_pkg.sv rjec_cone_pkg.sv rjec_delay.sv rjec_crc64.sv rjec_cone_results.sv rjec_cone_jet_out.sv rjec_cone_tau_out.sv rjec_cone_results_ref.sv rjec_cone_jet_out_ref.sv rjec_cone_tau_out_ref.sv rjec_cone_results_fv.sv
cover_records: read_slang -D FORMAL -D COVER_RECORDS --top rjec_cone_results_fv rjec_cand_pkg.sv rjec_cone_pkg.sv rjec_delay.sv rjec_crc64.sv rjec_cone_results.sv rjec_cone_jet_out.sv rjec_cone_tau_out.sv rjec_cone_results_ref.sv rjec_cone_jet_out_ref.sv rjec_cone_tau_out_ref.sv rjec_cone_results_fv.sv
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
