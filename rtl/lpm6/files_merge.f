rtl/merge/chn_merge_pkg.sv
rtl/merge/chn_merge_decode.sv
rtl/merge/chn_merge_format.sv
rtl/merge/chn_merge_build.sv
rtl/merge/chn_merge_ramq.sv
rtl/lpm6/chn_lpm6_merge_pkg.sv
rtl/lpm6/chn_lpm6_merge_entry.sv
rtl/lpm6/chn_lpm6_merge_cover.sv
rtl/lpm6/chn_lpm6_merge_store.sv
rtl/lpm6/chn_lpm6_merge_reloc.sv
rtl/lpm6/chn_lpm6_merge_node.sv
rtl/lpm6/chn_lpm6_merge_commit.sv
rtl/lpm6/chn_lpm6_merge_long.sv
rtl/lpm6/chn_lpm6_merge_seq.sv
rtl/lpm6/chn_lpm6_merge.sv
