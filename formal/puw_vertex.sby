[tasks]
hist
search
cover

[options]
hist: mode prove
hist: depth 2
search: mode prove
search: depth 2
cover: mode cover
cover: depth 14

[engines]
hist: smtbmc bitwuzla
search: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL --top rjec_puw_vertex_fv rjec_cand_pkg.sv rjec_puw_pkg.sv rjec_delay.sv rjec_puw_vertex.sv rjec_puw_vertex_ref.sv rjec_puw_vertex_fv.sv
prep -top rjec_puw_vertex_fv
hist: chformal -remove */Level2_L */Level4_L */Best_L */Format_L */Choice_A */WindowSum_A */NoVertex_A */Centre_A
search: chformal -assert2assume */Bins_L */Snapshot_L */Valid_L */Window_L */Result_A
cover: chformal -assert -remove

[files]
../rtl/rjec_assert.svh
../rtl/rjec_cand_pkg.sv
../rtl/rjec_delay.sv
../rtl/puw/rjec_puw_pkg.sv
../rtl/puw/rjec_puw_vertex.sv
rjec_puw_vertex_ref.sv
rjec_puw_vertex_fv.sv
