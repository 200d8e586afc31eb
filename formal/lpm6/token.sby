# Merge tokens at an IPv6 chunk stage (stage 7, pools of 16 pages), proved
# for every depth by PDR. The chunk, cover and leaf RAMs are written only in
# the cycle that a token reaches them (the leaf RAM four cycles after the
# others), only with the head of their merge queue, and a token pops each
# queue head exactly once and performs it in its slot. The SRAM macros' read
# data is left free.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top chn_lpm6_token_formal chn_pkg.sv chn_lpm6_pkg.sv chn_ram_sp.sv chn_delay.sv chn_trie_ram.sv chn_popcount16.sv chn_chunk_stage.sv fakeram7_2048x39_box.sv chn_lpm6_token_formal.sv
prep -top chn_lpm6_token_formal
cutpoint -blackbox

[files]
rtl/pkg/chn_pkg.sv
rtl/lpm6/chn_lpm6_pkg.sv
rtl/common/chn_ram_sp.sv
rtl/common/chn_delay.sv
rtl/lookup/chn_trie_ram.sv
rtl/lookup/chn_popcount16.sv
rtl/lookup/chn_chunk_stage.sv
dv/mutants/equiv/fakeram7_2048x39_box.sv
formal/lpm6/chn_lpm6_token_formal.sv
