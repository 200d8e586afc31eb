rtl/chk/chn_alloc_chk.sv
rtl/chk/chn_alloc_bind.sv
rtl/chk/chn_alloc_pool_chk.sv
rtl/chk/chn_alloc_pool_bind.sv
