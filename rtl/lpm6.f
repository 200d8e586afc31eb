rtl/pkg/chn_pkg.sv
rtl/lpm6/chn_lpm6_pkg.sv
rtl/common/chn_delay.sv
rtl/common/chn_fifo.sv
rtl/common/chn_ram_sp.sv
rtl/common/chn_reset_sync.sv
rtl/fe/chn_fe_port.sv
rtl/fe/chn_fe_share.sv
rtl/fe/chn_fe_arb.sv
rtl/fe/chn_fe.sv
rtl/lookup/chn_popcount16.sv
rtl/regs/chn_regs_counter.sv
rtl/regs/chn_regs_access.sv
rtl/regs/chn_regs_core.sv
-f rtl/lpm6/files_lookup.f
-f rtl/lpm6/files_update.f
-f rtl/lpm6/files_merge.f
rtl/lpm6/chn_lpm6_top.sv
