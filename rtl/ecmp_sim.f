dv/models/fakeram7_2048x39.sv
rtl/chk/chn_ecmp_fe_chk.sv
rtl/chk/chn_ecmp_fe_bind.sv
rtl/chk/chn_ecmp_pipe_chk.sv
rtl/chk/chn_ecmp_pipe_bind.sv
rtl/chk/chn_ecmp_regs_chk.sv
rtl/chk/chn_ecmp_regs_bind.sv
-f rtl/chk/ecmp_maint_chk.f
