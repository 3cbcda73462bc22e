+incdir+../rtl
rjec_tag_line_ref.sv
rjec_tag_line_sva.sv
rjec_tag_front_ref.sv
rjec_tag_front_sva.sv
rjec_tag_forest_ref.sv
rjec_tag_forest_sva.sv
