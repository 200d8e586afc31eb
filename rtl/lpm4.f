rtl/pkg/chn_pkg.sv
rtl/common/chn_delay.sv
rtl/common/chn_fifo.sv
rtl/common/chn_ram_sp.sv
rtl/common/chn_reset_sync.sv
-f rtl/fe/files.f
-f rtl/lookup/files.f
-f rtl/update/files.f
-f rtl/merge/files.f
-f rtl/alloc/files.f
-f rtl/regs/files.f
rtl/top/chn_lpm_core.sv
rtl/top/chn_lpm4_top.sv
