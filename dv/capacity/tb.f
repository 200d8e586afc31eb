-f rtl/lpm4.f
dv/models/fakeram7_2048x39.sv
dv/capacity/tb_capacity.sv
