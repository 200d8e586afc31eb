rtl/ecmp/chn_ecmp_fe.sv
rtl/ecmp/chn_ecmp_pipe.sv
rtl/ecmp/chn_ecmp_regs.sv
rtl/ecmp/chn_ecmp_core.sv
rtl/ecmp/chn_ecmp_top.sv
