rtl/chk/chn_lpm6_update_chk.sv
rtl/chk/chn_lpm6_delta_chk.sv
rtl/chk/chn_lpm6_update_bind.sv
