-f rtl/lpm6.f
-f rtl/lpm6_sim.f
dv/unit/lpm6_top/tb_lpm6_top.sv
