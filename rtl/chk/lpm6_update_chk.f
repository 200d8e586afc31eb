-f rtl/chk/update_chk.f
rtl/chk/chn_lpm6_alloc_chk.sv
rtl/chk/chn_lpm6_alloc_bind.sv
