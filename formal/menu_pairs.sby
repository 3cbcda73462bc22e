[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 14
cover: mode cover
cover: depth 32

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL --top rjec_menu_pairs_fv rjec_cand_pkg.sv rjec_menu_pkg.sv rjec_delay.sv rjec_dr2.sv rjec_trig_rom.sv rjec_menu_cosh_rom.sv rjec_menu_pair_cell.sv rjec_menu_pairs.sv rjec_menu_pairs_ref.sv rjec_menu_pairs_fv.sv
cutpoint w:u_pairs.*.u_cell.pass
prep -top rjec_menu_pairs_fv
cover: chformal -assert -remove

[files]
../rtl/rjec_assert.svh
../rtl/rjec_cand_pkg.sv
../rtl/rjec_delay.sv
../rtl/rjec_dr2.sv
../rtl/rjec_trig_rom.sv
../rtl/menu/rjec_menu_pkg.sv
../rtl/menu/rjec_menu_cosh_rom.sv
../rtl/menu/rjec_menu_pair_cell.sv
../rtl/menu/rjec_menu_pairs.sv
rjec_menu_pairs_ref.sv
rjec_menu_pairs_fv.sv
