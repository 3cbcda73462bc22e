-F ../../rtl/cone/rjec_cone.f
