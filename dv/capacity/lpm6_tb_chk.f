-f rtl/lpm6.f
-f rtl/lpm6_sim.f
dv/capacity/lpm6_tb.sv
