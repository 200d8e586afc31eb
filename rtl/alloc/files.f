rtl/alloc/chn_alloc_pool.sv
rtl/alloc/chn_alloc_reclaim.sv
rtl/alloc/chn_alloc_charge.sv
rtl/alloc/chn_alloc.sv
