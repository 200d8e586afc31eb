rtl/regs/chn_regs_counter.sv
rtl/regs/chn_regs_access.sv
rtl/regs/chn_regs_core.sv
rtl/regs/chn_regs_nhport.sv
rtl/regs/chn_regs.sv
