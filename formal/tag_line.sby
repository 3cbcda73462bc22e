[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 88
cover: skip 76

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL --top rjec_tag_line_fv rjec_cand_pkg.sv rjec_tag_pkg.sv rjec_crc64.sv rjec_ram_1r1w.sv rjec_tag_release.sv rjec_tag_out.sv rjec_tag_line_ref.sv rjec_tag_line_fv.sv
hierarchy -top rjec_tag_line_fv
cutpoint w:u_release.u_ram.read_data_o w:u_out.u_crc.crc_o
prep -top rjec_tag_line_fv
cover: chformal -assert -remove

[files]
../rtl/rjec_assert.svh
../rtl/rjec_cand_pkg.sv
../rtl/rjec_crc64.sv
../rtl/rjec_ram_1r1w.sv
../rtl/tag/rjec_tag_pkg.sv
../rtl/tag/rjec_tag_release.sv
../rtl/tag/rjec_tag_out.sv
rjec_tag_line_ref.sv
rjec_tag_line_fv.sv
