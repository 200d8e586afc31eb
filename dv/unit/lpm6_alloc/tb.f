rtl/pkg/chn_pkg.sv
rtl/lpm6/chn_lpm6_pkg.sv
rtl/common/chn_ram_sp.sv
dv/models/fakeram7_2048x39.sv
-f rtl/alloc/files.f
rtl/alloc/chn_alloc_query.sv
-f rtl/chk/alloc_chk.f
dv/unit/lpm6_alloc/tb_lpm6_alloc.sv
