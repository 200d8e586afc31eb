[options]
mode bmc
depth 60

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS --top chn_alloc_reclaim_formal chn_pkg.sv chn_alloc_reclaim.sv chn_alloc_reclaim_formal.sv
prep -top chn_alloc_reclaim_formal

[files]
rtl/pkg/chn_pkg.sv
rtl/alloc/chn_alloc_reclaim.sv
formal/alloc/chn_alloc_reclaim_formal.sv
