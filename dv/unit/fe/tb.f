rtl/pkg/chn_pkg.sv
rtl/common/chn_fifo.sv
-f rtl/fe/files.f
-f rtl/chk/fe_chk.f
dv/unit/fe/tb_fe_harness.sv
dv/unit/fe/tb_fe.sv
