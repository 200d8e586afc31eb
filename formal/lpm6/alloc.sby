# IPv6 allocator (chn_alloc at the page quota, with the IPv6 request, free
# and limit types) on LF1, C2 and LF2 at their IPv6 page sizes with 4, 4 and
# 2 pages, 2 VRFs and a reclaim delay cut to 4 cycles. Blocks are taken and
# freed in C2, holds are charged and released in all three pools. The LF1
# and LF2 RAM read data is left free, since no block is taken there.
#
# Bounded proof to depth 26. A cover run of the same harness to depth 24
# reached a lend of the C2 reserve at cycle 10, its return at 18, a page taken
# under a hold at 19, a freed block handed out again after the reclaim delay
# at 22 and a lend to a VRF that owns a page at 23, so every rule of the
# proof is exercised within the depth. Pages owned by both VRFs at once, a
# whole page that comes back into a hold and a swap of the reserve lie past
# it. The reclaim delay itself is proved apart at 118 cycles (reclaim.sby).

[options]
mode bmc
depth 26

[engines]
abc bmc3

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
