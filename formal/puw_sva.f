+incdir+../rtl
rjec_puw_vertex_ref.sv
rjec_puw_vertex_sva.sv
rjec_puw_out_ref.sv
rjec_puw_out_sva.sv
rjec_puw_front_ref.sv
rjec_puw_front_sva.sv
rjec_puw_pass_ref.sv
rjec_puw_pass_sva.sv
