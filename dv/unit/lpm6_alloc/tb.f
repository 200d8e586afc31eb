rtl/pkg/chn_pkg.sv
rtl/lpm6/chn_lpm6_pkg.sv
rtl/common/chn_ram_sp.sv
dv/models/fakeram7_2048x39.sv
rtl/alloc/chn_alloc_pool.sv
rtl/lpm6/chn_lpm6_alloc_reclaim.sv
rtl/lpm6/chn_lpm6_alloc_charge.sv
rtl/lpm6/chn_lpm6_alloc.sv
rtl/chk/chn_lpm6_alloc_chk.sv
rtl/chk/chn_lpm6_alloc_bind.sv
dv/unit/lpm6_alloc/tb_lpm6_alloc.sv
