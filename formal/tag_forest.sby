[tasks]
tables proof
read proof
walk0 walk proof
walk1 walk proof
walk2 walk proof
walk3 walk proof
score cut proof
cover cut

[options]
tables: mode prove
tables: depth 2
read: mode prove
read: depth 2
walk: mode prove
walk: depth 2
score: mode prove
score: depth 24
cover: mode cover
cover: depth 20

[engines]
tables: smtbmc bitwuzla
read: smtbmc bitwuzla
walk: smtbmc bitwuzla
score: smtbmc bitwuzla
cover: smtbmc yices

[script]
tables: read_slang -D FORMAL -G WalkLanes=0 -G Tables=1 --top rjec_tag_forest_fv rjec_cand_pkg.sv rjec_tag_pkg.sv rjec_delay.sv rjec_tag_lane.sv rjec_tag_leaf_sum.sv rjec_tag_forest.sv rjec_tag_forest_ref.sv rjec_tag_forest_fv.sv
read: read_slang -D FORMAL -G WalkLanes=0 -G ReadPort=1 --top rjec_tag_forest_fv rjec_cand_pkg.sv rjec_tag_pkg.sv rjec_delay.sv rjec_tag_lane.sv rjec_tag_leaf_sum.sv rjec_tag_forest.sv rjec_tag_forest_ref.sv rjec_tag_forest_fv.sv
walk0: read_slang -D FORMAL -G WalkLanes=15 --top rjec_tag_forest_fv rjec_cand_pkg.sv rjec_tag_pkg.sv rjec_delay.sv rjec_tag_lane.sv rjec_tag_leaf_sum.sv rjec_tag_forest.sv rjec_tag_forest_ref.sv rjec_tag_forest_fv.sv
walk1: read_slang -D FORMAL -G WalkLanes=240 --top rjec_tag_forest_fv rjec_cand_pkg.sv rjec_tag_pkg.sv rjec_delay.sv rjec_tag_lane.sv rjec_tag_leaf_sum.sv rjec_tag_forest.sv rjec_tag_forest_ref.sv rjec_tag_forest_fv.sv
walk2: read_slang -D FORMAL -G WalkLanes=3840 --top rjec_tag_forest_fv rjec_cand_pkg.sv rjec_tag_pkg.sv rjec_delay.sv rjec_tag_lane.sv rjec_tag_leaf_sum.sv rjec_tag_forest.sv rjec_tag_forest_ref.sv rjec_tag_forest_fv.sv
walk3: read_slang -D FORMAL -G WalkLanes=61440 --top rjec_tag_forest_fv rjec_cand_pkg.sv rjec_tag_pkg.sv rjec_delay.sv rjec_tag_lane.sv rjec_tag_leaf_sum.sv rjec_tag_forest.sv rjec_tag_forest_ref.sv rjec_tag_forest_fv.sv
score: read_slang -D FORMAL -G WalkLanes=0 -G Score=1 --top rjec_tag_forest_fv rjec_cand_pkg.sv rjec_tag_pkg.sv rjec_delay.sv rjec_tag_lane.sv rjec_tag_leaf_sum.sv rjec_tag_forest.sv rjec_tag_forest_ref.sv rjec_tag_forest_fv.sv
cover: read_slang -D FORMAL -G WalkLanes=15 --top rjec_tag_forest_fv rjec_cand_pkg.sv rjec_tag_pkg.sv rjec_delay.sv rjec_tag_lane.sv rjec_tag_leaf_sum.sv rjec_tag_forest.sv rjec_tag_forest_ref.sv rjec_tag_forest_fv.sv
hierarchy -top rjec_tag_forest_fv
cut: cutpoint w:u_forest.leaves
proof: chformal -cover -remove
prep -top rjec_tag_forest_fv
memory_map
opt -fast
cover: chformal -assert -remove

[files]
../rtl/rjec_assert.svh
../rtl/rjec_cand_pkg.sv
../rtl/rjec_delay.sv
../rtl/tag/rjec_tag_pkg.sv
../rtl/tag/rjec_tag_lane.sv
../rtl/tag/rjec_tag_leaf_sum.sv
../rtl/tag/rjec_tag_forest.sv
rjec_tag_forest_ref.sv
rjec_tag_forest_fv.sv
