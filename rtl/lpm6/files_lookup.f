rtl/lpm6/chn_lpm6_l1_stage.sv
rtl/lpm6/chn_lpm6_chunk_stage.sv
rtl/lpm6/chn_lpm6_resolve.sv
rtl/lpm6/chn_lpm6_regs.sv
