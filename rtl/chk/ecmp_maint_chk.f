rtl/chk/chn_ecmp_maint_chk.sv
rtl/chk/chn_ecmp_maint_bind.sv
