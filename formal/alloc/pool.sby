[options]
mode bmc
depth 24

[engines]
# bitwuzla reaches the depth in 38 CPU-seconds, abc bmc3 took 111
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top chn_alloc_pool_formal chn_pkg.sv chn_ram_sp.sv chn_alloc_pool.sv chn_alloc_pool_formal.sv
prep -top chn_alloc_pool_formal

[files]
rtl/pkg/chn_pkg.sv
rtl/common/chn_ram_sp.sv
rtl/alloc/chn_alloc_pool.sv
formal/alloc/chn_alloc_pool_formal.sv
