dv/models/fakeram7_2048x39.sv
-f rtl/chk/fe_chk.f
-f rtl/chk/lookup_chk.f
-f rtl/chk/update_chk.f
-f rtl/chk/merge_chk.f
-f rtl/chk/alloc_chk.f
-f rtl/chk/regs_chk.f
rtl/chk/chn_reloc_chk.sv
rtl/chk/chn_reloc_bind.sv
