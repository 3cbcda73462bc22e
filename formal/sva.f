+incdir+../rtl
rjec_framer_ref.sv
rjec_framer_sva.sv
rjec_sorter_ref_pkg.sv
rjec_sorter_ref.sv
rjec_sorter_sva.sv
rjec_horner_ref.sv
rjec_horner_sva.sv
