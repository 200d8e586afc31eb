rtl/pkg/chn_pkg.sv
rtl/common/chn_fifo.sv
-f rtl/update/files.f
-f rtl/chk/update_chk.f
dv/unit/delta/tb_delta.sv
