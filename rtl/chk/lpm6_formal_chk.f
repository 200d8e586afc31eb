rtl/chk/chn_lpm6_rr_count.sv
rtl/chk/chn_lpm6_upd_formal_chk.sv
rtl/chk/chn_lpm6_formal_bind.sv
