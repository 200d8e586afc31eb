rtl/chk/chn_regs_chk.sv
rtl/chk/chn_regs_bind.sv
