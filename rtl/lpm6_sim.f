dv/models/fakeram7_2048x39.sv
-f rtl/chk/lpm6_lookup_chk.f
-f rtl/chk/lpm6_update_chk.f
-f rtl/chk/alloc_chk.f
-f rtl/chk/lpm6_merge_chk.f
-f rtl/chk/lpm6_formal_chk.f
