rtl/chk/chn_lpm6_merge_chk.sv
rtl/chk/chn_lpm6_merge_bind.sv
