rtl/ecmp/chn_ecmp_cmd.sv
rtl/ecmp/chn_ecmp_region.sv
rtl/ecmp/chn_ecmp_engine_div.sv
rtl/ecmp/chn_ecmp_engine_rank.sv
rtl/ecmp/chn_ecmp_engine_set.sv
rtl/ecmp/chn_ecmp_engine.sv
rtl/ecmp/chn_ecmp_maint.sv
