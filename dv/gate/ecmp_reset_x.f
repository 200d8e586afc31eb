rtl/pkg/chn_pkg.sv
rtl/ecmp/chn_ecmp_pkg.sv
dv/models/fakeram7_2048x39.sv
+define+CHN_ECMP
dv/gate/tb_reset_x.sv
