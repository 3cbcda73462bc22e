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
read_slang -D FORMAL --top rjec_puw_out_fv rjec_cand_pkg.sv rjec_puw_pkg.sv rjec_crc64.sv rjec_puw_out.sv rjec_puw_out_ref.sv rjec_puw_out_fv.sv
prep -top rjec_puw_out_fv

[files]
../rtl/rjec_assert.svh
../rtl/rjec_cand_pkg.sv
../rtl/rjec_crc64.sv
../rtl/puw/rjec_puw_pkg.sv
../rtl/puw/rjec_puw_out.sv
rjec_puw_out_ref.sv
rjec_puw_out_fv.sv
