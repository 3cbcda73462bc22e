[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top rjec_sorter_fv rjec_pkg.sv rjec_sorter.sv rjec_sorter_ref_pkg.sv rjec_sorter_ref.sv rjec_sorter_fv.sv
prep -top rjec_sorter_fv

[files]
../rtl/rjec_pkg.sv
../rtl/rjec_assert.svh
../rtl/rjec_sorter.sv
rjec_sorter_ref_pkg.sv
rjec_sorter_ref.sv
rjec_sorter_fv.sv
