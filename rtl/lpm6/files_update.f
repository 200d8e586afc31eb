rtl/update/chn_delta_pkg.sv
rtl/update/chn_delta_find.sv
rtl/update/chn_delta_match.sv
rtl/update/chn_delta_offer.sv
rtl/update/chn_delta_buf.sv
rtl/update/chn_cmd_check.sv
rtl/lpm6/chn_lpm6_cmd_parse.sv
rtl/update/chn_upd_proc.sv
rtl/alloc/chn_alloc_pool.sv
rtl/alloc/chn_alloc_reclaim.sv
rtl/alloc/chn_alloc_charge.sv
rtl/alloc/chn_alloc.sv
rtl/alloc/chn_alloc_query.sv
