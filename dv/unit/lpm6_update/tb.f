rtl/pkg/chn_pkg.sv
rtl/lpm6/chn_lpm6_pkg.sv
rtl/common/chn_delay.sv
rtl/common/chn_fifo.sv
rtl/update/chn_delta_pkg.sv
rtl/update/chn_delta_find.sv
rtl/update/chn_cmd_check.sv
rtl/lpm6/chn_lpm6_cmd_parse.sv
rtl/update/chn_upd_proc.sv
rtl/update/chn_delta_match.sv
rtl/update/chn_delta_offer.sv
rtl/update/chn_delta_buf.sv
-f rtl/chk/update_chk.f
dv/unit/lpm6_update/tb_lpm6_update.sv
