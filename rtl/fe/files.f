rtl/fe/chn_fe_port.sv
rtl/fe/chn_fe_share.sv
rtl/fe/chn_fe_arb.sv
rtl/fe/chn_fe.sv
