rtl/pkg/chn_pkg.sv
rtl/common/chn_ram_sp.sv
-f rtl/alloc/files.f
-f rtl/chk/alloc_chk.f
dv/models/fakeram7_2048x39.sv
dv/unit/alloc/tb_alloc.sv
