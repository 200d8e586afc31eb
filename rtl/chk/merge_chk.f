rtl/chk/chn_merge_chk.sv
rtl/chk/chn_merge_bind.sv
