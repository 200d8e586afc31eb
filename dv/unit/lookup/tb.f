rtl/pkg/chn_pkg.sv
rtl/common/chn_ram_sp.sv
rtl/common/chn_delay.sv
dv/models/fakeram7_2048x39.sv
-f rtl/lookup/files.f
rtl/chk/chn_lookup_chk_pkg.sv
rtl/chk/chn_l1_chk.sv
rtl/chk/chn_chunk_chk.sv
rtl/chk/chn_resolve_chk.sv
rtl/chk/chn_lookup_chk.sv
rtl/chk/chn_lookup_bind.sv
dv/unit/lookup/tb_lookup_pkg.sv
dv/unit/lookup/tb_lookup_harness.sv
dv/unit/lookup/tb_lookup.sv
