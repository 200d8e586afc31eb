# Cover run of the IPv6 allocator harness (alloc.sby): a grant of a hold in
# C2, a page taken under it (cycle 19), a lend of the C2 reserve (10), its
# return (18), a freed block handed out again after the reclaim delay (22)
# and a lend to a VRF that owns a page (23), each within the 26 cycles of
# the bounded proof.

[options]
mode cover
depth 24

[engines]
btor btormc

[script]
read_slang -D SYNTHESIS --top chn_lpm6_alloc_formal chn_pkg.sv chn_lpm6_pkg.sv chn_delta_pkg.sv chn_lpm6_formal_pkg.sv chn_ram_sp.sv chn_alloc_pool.sv chn_alloc_reclaim.sv chn_alloc_charge.sv chn_alloc.sv chn_lpm6_alloc_formal.sv
prep -top chn_lpm6_alloc_formal
cutpoint w:dut.g_pool?0?.u_pool.u_node_ram.rsp_rdata w:dut.g_pool?0?.u_pool.u_prev_ram.rsp_rdata
cutpoint w:dut.g_pool?2?.u_pool.u_node_ram.rsp_rdata w:dut.g_pool?2?.u_pool.u_prev_ram.rsp_rdata
opt_clean

[files]
rtl/pkg/chn_pkg.sv
rtl/lpm6/chn_lpm6_pkg.sv
rtl/update/chn_delta_pkg.sv
rtl/chk/chn_lpm6_formal_pkg.sv
rtl/common/chn_ram_sp.sv
rtl/alloc/chn_alloc_pool.sv
rtl/alloc/chn_alloc_reclaim.sv
rtl/alloc/chn_alloc_charge.sv
rtl/alloc/chn_alloc.sv
formal/lpm6/chn_lpm6_alloc_formal.sv
