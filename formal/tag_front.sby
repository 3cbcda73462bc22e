[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 78

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL --top rjec_tag_front_fv rjec_cand_pkg.sv rjec_tag_pkg.sv rjec_delay.sv rjec_crc64.sv rjec_cand_framer.sv rjec_tag_front.sv rjec_tag_front_ref.sv rjec_tag_front_fv.sv
hierarchy -top rjec_tag_front_fv
cutpoint w:u_front.u_framer.u_crc.crc_o w:u_front.u_word_delay.data_o
prep -top rjec_tag_front_fv
cover: chformal -assert -remove

[files]
../rtl/rjec_assert.svh
../rtl/rjec_cand_pkg.sv
../rtl/rjec_delay.sv
../rtl/rjec_crc64.sv
../rtl/rjec_cand_framer.sv
../rtl/tag/rjec_tag_pkg.sv
../rtl/tag/rjec_tag_front.sv
rjec_tag_front_ref.sv
rjec_tag_front_fv.sv
