rtl/pkg/chn_pkg.sv
rtl/common/chn_fifo.sv
rtl/common/chn_ram_sp.sv
rtl/common/chn_delay.sv
dv/models/fakeram7_2048x39.sv
-f rtl/merge/files.f
-f rtl/chk/merge_chk.f
+incdir+dv/unit/merge
dv/unit/merge/tb_merge.sv
