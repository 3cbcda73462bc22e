[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 18

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top rjec_horner_fv rjec_pkg.sv rjec_delay.sv rjec_beat_delay.sv rjec_ram_sp.sv rjec_horner.sv rjec_horner_ref.sv rjec_horner_fv.sv
prep -top rjec_horner_fv

[files]
../rtl/rjec_pkg.sv
../rtl/rjec_assert.svh
../rtl/rjec_delay.sv
../rtl/rjec_beat_delay.sv
../rtl/rjec_ram_sp.sv
../rtl/rjec_horner.sv
rjec_horner_ref.sv
rjec_horner_fv.sv
