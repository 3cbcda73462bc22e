[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top rjec_cone_sorter_fv rjec_cand_pkg.sv rjec_cone_pkg.sv rjec_cone_sorter.sv rjec_cone_sorter_ref.sv rjec_cone_sorter_fv.sv
prep -top rjec_cone_sorter_fv

[files]
../rtl/rjec_assert.svh
../rtl/rjec_cand_pkg.sv
../rtl/cone/rjec_cone_pkg.sv
../rtl/cone/rjec_cone_sorter.sv
rjec_cone_sorter_ref.sv
rjec_cone_sorter_fv.sv
