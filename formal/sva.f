+incdir+../rtl
rjec_framer_sva.sv
rjec_sorter_sva.sv
