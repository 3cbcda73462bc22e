-F ../../rtl/puw/rjec_puw.f
-F ../../formal/puw_sva.f
