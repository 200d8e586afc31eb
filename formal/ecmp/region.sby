# Bounded proof of 48 cycles from reset, which holds two allocations with a
# release between them.

[options]
mode bmc
depth 48

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS --top chn_ecmp_region_formal chn_ecmp_pkg.sv chn_ecmp_region.sv chn_ecmp_region_formal.sv
prep -top chn_ecmp_region_formal

[files]
rtl/ecmp/chn_ecmp_pkg.sv
rtl/ecmp/chn_ecmp_region.sv
formal/ecmp/chn_ecmp_region_formal.sv
