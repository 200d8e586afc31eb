rtl/pkg/chn_pkg.sv
rtl/lpm6/chn_lpm6_pkg.sv
rtl/common/chn_ram_sp.sv
rtl/common/chn_delay.sv
dv/models/fakeram7_2048x39.sv
rtl/lookup/chn_popcount16.sv
rtl/lookup/chn_trie_ram.sv
rtl/lookup/chn_l1_stage.sv
rtl/lookup/chn_chunk_stage.sv
rtl/chk/chn_lookup_chk_pkg.sv
rtl/chk/chn_lpm6_lookup_chk_pkg.sv
rtl/chk/chn_l1_chk.sv
rtl/chk/chn_chunk_chk.sv
rtl/chk/chn_lpm6_lookup_bind.sv
dv/unit/lpm6_lookup/tb_lpm6_lookup_pkg.sv
dv/unit/lpm6_lookup/tb_lpm6_lookup.sv
