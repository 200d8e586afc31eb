rtl/chk/chn_fe_chk.sv
rtl/chk/chn_fe_bind.sv
