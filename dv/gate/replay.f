dv/gate/tb_replay.sv
