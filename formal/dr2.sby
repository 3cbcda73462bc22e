[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top rjec_dr2_fv rjec_cand_pkg.sv rjec_dr2.sv rjec_dr2_ref.sv rjec_dr2_fv.sv
prep -top rjec_dr2_fv

[files]
../rtl/rjec_assert.svh
../rtl/rjec_cand_pkg.sv
../rtl/rjec_dr2.sv
rjec_dr2_ref.sv
rjec_dr2_fv.sv
