-F ../../rtl/tag/rjec_tag.f
-F ../../formal/tag_sva.f
