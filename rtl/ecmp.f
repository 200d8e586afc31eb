rtl/pkg/chn_pkg.sv
rtl/ecmp/chn_ecmp_pkg.sv
rtl/common/chn_delay.sv
rtl/common/chn_fifo.sv
rtl/common/chn_ram_sp.sv
rtl/common/chn_reset_sync.sv
rtl/fe/chn_fe_port.sv
rtl/fe/chn_fe_share.sv
rtl/fe/chn_fe_arb.sv
rtl/regs/chn_regs_counter.sv
-f rtl/ecmp/files_maint.f
-f rtl/ecmp/files.f
