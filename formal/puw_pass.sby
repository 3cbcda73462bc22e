[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 28

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top rjec_puw_pass_fv rjec_cand_pkg.sv rjec_puw_pkg.sv rjec_delay.sv rjec_dr2.sv rjec_puw_g_rom.sv rjec_puw_log_rom.sv rjec_puw_sigmoid_rom.sv rjec_puw_activity.sv rjec_puw_weight.sv rjec_puw_pass.sv rjec_puw_pass_ref.sv rjec_puw_pass_fv.sv
prep -top rjec_puw_pass_fv
cutpoint rjec_puw_pass_fv/w:u_pass.u_activity.sum_o rjec_puw_pass_fv/w:u_pass.u_weight.s4_t_q
memory_map -rom-only
opt_clean
cover: chformal -assert -remove

[files]
../rtl/rjec_assert.svh
../rtl/rjec_cand_pkg.sv
../rtl/rjec_delay.sv
../rtl/rjec_dr2.sv
../rtl/puw/rjec_puw_pkg.sv
../rtl/puw/rjec_puw_g_rom.sv
../rtl/puw/rjec_puw_log_rom.sv
../rtl/puw/rjec_puw_sigmoid_rom.sv
../rtl/puw/rjec_puw_activity.sv
../rtl/puw/rjec_puw_weight.sv
../rtl/puw/rjec_puw_pass.sv
rjec_puw_pass_ref.sv
rjec_puw_pass_fv.sv
