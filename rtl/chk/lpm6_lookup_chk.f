rtl/chk/chn_lookup_chk_pkg.sv
rtl/chk/chn_lpm6_lookup_chk_pkg.sv
rtl/chk/chn_l1_chk.sv
rtl/chk/chn_chunk_chk.sv
rtl/chk/chn_resolve_chk.sv
-f rtl/chk/fe_chk.f
rtl/chk/chn_regs_chk.sv
rtl/chk/chn_lpm6_regs_bind.sv
rtl/chk/chn_lpm6_top_chk.sv
rtl/chk/chn_lpm6_lookup_bind.sv
