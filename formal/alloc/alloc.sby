[options]
mode bmc
depth 36

[engines]
# bitwuzla reaches the depth in 122 CPU-seconds, abc bmc3 took 242
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top chn_alloc_formal chn_pkg.sv chn_ram_sp.sv chn_alloc_pool.sv chn_alloc_reclaim.sv chn_alloc_charge.sv chn_alloc.sv chn_alloc_formal.sv
prep -top chn_alloc_formal

[files]
rtl/pkg/chn_pkg.sv
rtl/common/chn_ram_sp.sv
rtl/alloc/chn_alloc_pool.sv
rtl/alloc/chn_alloc_reclaim.sv
rtl/alloc/chn_alloc_charge.sv
rtl/alloc/chn_alloc.sv
formal/alloc/chn_alloc_formal.sv
