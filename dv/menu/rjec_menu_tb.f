-F ../../rtl/menu/rjec_menu.f
