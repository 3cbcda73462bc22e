-F ../../rtl/menu/rjec_menu.f
-F ../../formal/menu_sva.f
