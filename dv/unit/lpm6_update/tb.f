rtl/pkg/chn_pkg.sv
rtl/lpm6/chn_lpm6_pkg.sv
rtl/common/chn_delay.sv
rtl/common/chn_fifo.sv
rtl/update/chn_delta_pkg.sv
rtl/update/chn_delta_find.sv
rtl/lpm6/chn_lpm6_delta_pkg.sv
rtl/lpm6/chn_lpm6_cmd_parse.sv
rtl/lpm6/chn_lpm6_upd_proc.sv
rtl/lpm6/chn_lpm6_delta_match.sv
rtl/lpm6/chn_lpm6_delta_offer.sv
rtl/lpm6/chn_lpm6_delta_buf.sv
rtl/chk/chn_lpm6_update_chk.sv
rtl/chk/chn_lpm6_delta_chk.sv
rtl/chk/chn_lpm6_update_bind.sv
dv/unit/lpm6_update/tb_lpm6_update.sv
