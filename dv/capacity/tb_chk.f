-f rtl/lpm4.f
-f rtl/sim.f
dv/capacity/tb_capacity.sv
