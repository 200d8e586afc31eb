rtl/lookup/chn_popcount16.sv
rtl/lookup/chn_trie_ram.sv
rtl/lookup/chn_l1_stage.sv
rtl/lookup/chn_chunk_stage.sv
rtl/lookup/chn_resolve.sv
