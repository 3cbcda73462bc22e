[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 72

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top rjec_framer_fv rjec_pkg.sv rjec_crc64.sv rjec_framer.sv rjec_framer_ref.sv rjec_framer_fv.sv
prep -top rjec_framer_fv

[files]
../rtl/rjec_pkg.sv
../rtl/rjec_assert.svh
../rtl/rjec_crc64.sv
../rtl/rjec_framer.sv
rjec_framer_ref.sv
rjec_framer_fv.sv
