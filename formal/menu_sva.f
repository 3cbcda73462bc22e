+incdir+../rtl
rjec_menu_pairs_ref.sv
rjec_menu_pairs_sva.sv
