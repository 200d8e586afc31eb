rtl/lookup/chn_trie_ram.sv
rtl/lookup/chn_l1_stage.sv
rtl/lookup/chn_chunk_stage.sv
rtl/lookup/chn_resolve.sv
rtl/lpm6/chn_lpm6_regs.sv
