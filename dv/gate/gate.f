rtl/pkg/chn_pkg.sv
dv/models/fakeram7_2048x39.sv
dv/gate/chn_gate_x_chk.sv
dv/gate/chn_gate_bind.sv
