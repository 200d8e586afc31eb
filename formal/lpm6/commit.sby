# Commit order of the IPv6 merge store, which every merge commit passes,
# with the sequencer, builder, allocator and the request queues modelled
# around it (one count of queued writes, popped by tokens). Bounded proof to
# depth 24. A commit goes into empty queues once the early tokens have passed
# (so its token carries nothing queued before it), each commit command makes
# exactly one commit and nothing follows it in its run, a node's own writes
# make none, and replaced blocks are freed only once the commit has left the
# queues. A commit command runs from start to done in about 10 cycles, and
# planted faults in the barrier and the drain failed at steps 11 and 5, so
# the depth spans whole commit runs. A node run that waits long on the
# allocator can run past it. That the sequencer sends one commit command per
# entry or step is asserted in the simulator only.

[options]
mode bmc
depth 24

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS --top chn_lpm6_commit_formal chn_pkg.sv chn_lpm6_pkg.sv chn_merge_pkg.sv chn_lpm6_merge_pkg.sv chn_merge_decode.sv chn_merge_format.sv chn_lpm6_merge_store.sv chn_lpm6_commit_formal.sv
prep -top chn_lpm6_commit_formal

[files]
rtl/pkg/chn_pkg.sv
rtl/lpm6/chn_lpm6_pkg.sv
rtl/merge/chn_merge_pkg.sv
rtl/lpm6/chn_lpm6_merge_pkg.sv
rtl/merge/chn_merge_decode.sv
rtl/merge/chn_merge_format.sv
rtl/lpm6/chn_lpm6_merge_store.sv
formal/lpm6/chn_lpm6_commit_formal.sv
