[tasks]
prove
cover
cover_records

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24
cover_records: mode cover
cover_records: depth 104
cover_records: skip 90

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
cover_records: smtbmc yices

[script]
prove: read_slang -D FORMAL --top rjec_menu_line_fv rjec_cand_pkg.sv rjec_menu_pkg.sv rjec_ram_1r1w.sv rjec_menu_decision.sv rjec_menu_line.sv rjec_menu_line_ref.sv rjec_menu_line_fv.sv
cover: read_slang -D FORMAL -D COVER --top rjec_menu_line_fv rjec_cand_pkg.sv rjec_menu_pkg.sv rjec_ram_1r1w.sv rjec_menu_decision.sv rjec_menu_line.sv rjec_menu_line_ref.sv rjec_menu_line_fv.sv
cover_records: read_slang -D FORMAL -D COVER -D COVER_RECORDS --top rjec_menu_line_fv rjec_cand_pkg.sv rjec_menu_pkg.sv rjec_ram_1r1w.sv rjec_menu_decision.sv rjec_menu_line.sv rjec_menu_line_ref.sv rjec_menu_line_fv.sv
hierarchy -top rjec_menu_line_fv
cutpoint w:u_decision.final_record_q
cover: cutpoint w:u_line.u_ram_lower.read_data_o w:u_line.u_ram_upper.read_data_o
cover_records: cutpoint w:u_line.u_ram_lower.read_data_o w:u_line.u_ram_upper.read_data_o
prep -top rjec_menu_line_fv
cover: chformal -assert -remove
cover_records: chformal -assert -remove

[files]
../rtl/rjec_assert.svh
../rtl/rjec_cand_pkg.sv
../rtl/rjec_ram_1r1w.sv
../rtl/menu/rjec_menu_pkg.sv
../rtl/menu/rjec_menu_decision.sv
../rtl/menu/rjec_menu_line.sv
rjec_menu_line_ref.sv
rjec_menu_line_fv.sv
