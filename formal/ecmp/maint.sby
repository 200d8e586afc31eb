# Bounded proof of 35 cycles, started from the state that simulation reaches
# after reset and initialization. One DESTROY runs from its transfer to the
# release of its region within the bound. The region allocator is replaced by
# a free-choice model with a proof of its own.

[options]
mode bmc
depth 35

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top chn_ecmp_maint_formal chn_ecmp_pkg.sv chn_fifo.sv chn_ecmp_cmd.sv chn_ecmp_region_abstract.sv chn_ecmp_engine_div.sv chn_ecmp_engine_rank.sv chn_ecmp_engine_set.sv chn_ecmp_engine.sv chn_ecmp_maint.sv chn_ecmp_maint_formal.sv
prep -top chn_ecmp_maint_formal
chformal -lower
sim -clock clk -resetn rst_n -rstlen 2 -n 1100 -w -q
setundef -undriven -anyseq

[files]
rtl/ecmp/chn_ecmp_pkg.sv
rtl/common/chn_fifo.sv
rtl/ecmp/chn_ecmp_cmd.sv
formal/ecmp/chn_ecmp_region_abstract.sv
rtl/ecmp/chn_ecmp_engine_div.sv
rtl/ecmp/chn_ecmp_engine_rank.sv
rtl/ecmp/chn_ecmp_engine_set.sv
rtl/ecmp/chn_ecmp_engine.sv
rtl/ecmp/chn_ecmp_maint.sv
formal/ecmp/chn_ecmp_maint_formal.sv
