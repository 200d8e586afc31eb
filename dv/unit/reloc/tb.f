rtl/pkg/chn_pkg.sv
rtl/merge/chn_merge_pkg.sv
rtl/merge/chn_merge_reloc.sv
rtl/chk/chn_reloc_chk.sv
rtl/chk/chn_reloc_bind.sv
dv/unit/reloc/tb_reloc.sv
