-F ../rtl/rjec.f
-F ../formal/sva.f
