-f rtl/chk/update_chk.f
