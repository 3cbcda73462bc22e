+incdir+../rtl
rjec_menu_pairs_ref.sv
rjec_menu_pairs_sva.sv
rjec_menu_line_ref.sv
rjec_menu_line_sva.sv
