rtl/pkg/chn_pkg.sv
rtl/common/chn_fifo.sv
rtl/common/chn_ram_sp.sv
dv/models/fakeram7_2048x39.sv
rtl/lpm6/chn_lpm6_pkg.sv
-f rtl/lpm6/files_merge.f
-f rtl/chk/lpm6_merge_chk.f
dv/unit/lpm6_merge/tb_lpm6_merge.sv
