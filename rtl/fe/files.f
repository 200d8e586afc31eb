rtl/fe/chn_fe_arb.sv
rtl/fe/chn_fe.sv
