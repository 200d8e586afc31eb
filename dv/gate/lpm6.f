+define+CHN_LPM6
rtl/pkg/chn_pkg.sv
rtl/lpm6/chn_lpm6_pkg.sv
dv/models/fakeram7_2048x39.sv
