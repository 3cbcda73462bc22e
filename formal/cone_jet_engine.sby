[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top rjec_cone_jet_engine_fv rjec_cand_pkg.sv rjec_cone_pkg.sv rjec_delay.sv rjec_dr2.sv rjec_cone_sums.sv rjec_cone_seed_loop.sv rjec_cone_jet_engine.sv rjec_cone_jet_engine_ref.sv rjec_cone_jet_engine_fv.sv
cutpoint w:u_jet.dr2 w:u_jet.sum w:u_jet.saturated w:u_jet.count
prep -top rjec_cone_jet_engine_fv

[files]
../rtl/rjec_assert.svh
../rtl/rjec_delay.sv
../rtl/rjec_cand_pkg.sv
../rtl/cone/rjec_cone_pkg.sv
../rtl/rjec_dr2.sv
../rtl/cone/rjec_cone_sums.sv
../rtl/cone/rjec_cone_seed_loop.sv
../rtl/cone/rjec_cone_jet_engine.sv
rjec_cone_jet_engine_ref.sv
rjec_cone_jet_engine_fv.sv
