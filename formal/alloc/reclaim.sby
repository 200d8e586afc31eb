[options]
mode bmc
# Eight pushes fill the queue in cycles 1 to 8 and leave after the 34-cycle
# delay in cycles 35 to 42, while pushes from cycle 36 refill the freed slots.
# In cycle 43 the first refilled slot is at the head again, seven cycles after
# its push, so every slot has been reused with both pointers wrapped, and an
# early or changed pop of a reused entry falls within depth 44.
depth 44

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS --top chn_alloc_reclaim_formal chn_pkg.sv chn_alloc_reclaim.sv chn_alloc_reclaim_formal.sv
prep -top chn_alloc_reclaim_formal

[files]
rtl/pkg/chn_pkg.sv
rtl/alloc/chn_alloc_reclaim.sv
formal/alloc/chn_alloc_reclaim_formal.sv
