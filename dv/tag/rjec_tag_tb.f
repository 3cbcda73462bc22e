-F ../../rtl/tag/rjec_tag.f
