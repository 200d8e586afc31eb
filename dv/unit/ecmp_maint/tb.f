rtl/ecmp/chn_ecmp_pkg.sv
rtl/common/chn_fifo.sv
-f rtl/ecmp/files_maint.f
-f rtl/chk/ecmp_maint_chk.f
+incdir+dv/unit/ecmp_maint
dv/unit/ecmp_maint/tb_ecmp_maint.sv
