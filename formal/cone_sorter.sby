[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 70

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL --top rjec_cone_sorter_fv rjec_cand_pkg.sv rjec_cone_pkg.sv rjec_cone_sorter.sv rjec_cone_sorter_ref.sv rjec_cone_sorter_fv.sv
cover: read_slang -D FORMAL -D COVER --top rjec_cone_sorter_fv rjec_cand_pkg.sv rjec_cone_pkg.sv rjec_cone_sorter.sv rjec_cone_sorter_ref.sv rjec_cone_sorter_fv.sv
prep -top rjec_cone_sorter_fv

[files]
../rtl/rjec_assert.svh
../rtl/rjec_cand_pkg.sv
../rtl/cone/rjec_cone_pkg.sv
../rtl/cone/rjec_cone_sorter.sv
rjec_cone_sorter_ref.sv
rjec_cone_sorter_fv.sv
