rtl/pkg/chn_pkg.sv
-f rtl/regs/files.f
-f rtl/chk/regs_chk.f
dv/unit/regs/tb_regs_harness.sv
dv/unit/regs/tb_regs.sv
