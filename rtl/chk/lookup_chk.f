rtl/chk/chn_lookup_chk_pkg.sv
rtl/chk/chn_l1_chk.sv
rtl/chk/chn_chunk_chk.sv
rtl/chk/chn_resolve_chk.sv
rtl/chk/chn_lookup_chk.sv
rtl/chk/chn_lookup_bind.sv
rtl/chk/chn_lookup_core_bind.sv
