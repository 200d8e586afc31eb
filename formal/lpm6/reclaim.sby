# Reclaim queue of the IPv6 allocator at the IPv6 free type and the reclaim
# delay L + 8 = 118 cycles, proved for every depth by induction. A free
# leaves in order, unchanged, never before 118 cycles from its request and
# once they have passed. The harness asserts that the queue's pointers, count,
# ages and entries follow its reference queue, which makes the step inductive.

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top chn_lpm6_reclaim_formal chn_pkg.sv chn_lpm6_pkg.sv chn_alloc_reclaim.sv chn_lpm6_reclaim_formal.sv
prep -top chn_lpm6_reclaim_formal

[files]
rtl/pkg/chn_pkg.sv
rtl/lpm6/chn_lpm6_pkg.sv
rtl/alloc/chn_alloc_reclaim.sv
formal/lpm6/chn_lpm6_reclaim_formal.sv
