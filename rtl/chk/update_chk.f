rtl/chk/chn_delta_chk.sv
rtl/chk/chn_update_chk.sv
rtl/chk/chn_update_bind.sv
