-f rtl/lpm6.f
dv/models/fakeram7_2048x39.sv
dv/capacity/lpm6_tb.sv
