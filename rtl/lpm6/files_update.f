rtl/update/chn_delta_pkg.sv
rtl/update/chn_delta_find.sv
rtl/lpm6/chn_lpm6_delta_pkg.sv
rtl/lpm6/chn_lpm6_cmd_parse.sv
rtl/lpm6/chn_lpm6_upd_proc.sv
rtl/lpm6/chn_lpm6_delta_match.sv
rtl/lpm6/chn_lpm6_delta_offer.sv
rtl/lpm6/chn_lpm6_delta_buf.sv
rtl/alloc/chn_alloc_pool.sv
rtl/alloc/chn_alloc_reclaim.sv
rtl/alloc/chn_alloc_charge.sv
rtl/alloc/chn_alloc.sv
rtl/alloc/chn_alloc_query.sv
