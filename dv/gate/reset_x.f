dv/gate/tb_reset_x.sv
