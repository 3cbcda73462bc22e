-F ../../rtl/puw/rjec_puw.f
