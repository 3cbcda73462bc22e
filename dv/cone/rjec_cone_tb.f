-F ../../rtl/cone/rjec_cone.f
-F ../../formal/cone_sva.f
