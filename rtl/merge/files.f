rtl/merge/chn_merge_pkg.sv
rtl/merge/chn_merge_seq_pkg.sv
rtl/merge/chn_merge_entry.sv
rtl/merge/chn_merge_decode.sv
rtl/merge/chn_merge_format.sv
rtl/merge/chn_merge_build.sv
rtl/merge/chn_merge_ramq.sv
rtl/merge/chn_merge_cover.sv
rtl/merge/chn_merge_access.sv
rtl/merge/chn_merge_commit.sv
rtl/merge/chn_merge_seq.sv
rtl/merge/chn_merge_step.sv
rtl/merge/chn_merge.sv
rtl/merge/chn_merge_reloc.sv
