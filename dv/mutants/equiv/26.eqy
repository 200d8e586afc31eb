# =============================================================================
# 26.eqy : lpm4 top with the tied-off next-hop port write
# =============================================================================

# Without RPF the resolve stage holds no next-hop-to-port table, so the write
# flag of that port drives nothing in the lpm4 build. Units other than the
# register block's own logic and resolve, register core and counters among
# them, are the same in both designs and are compared at their pins as black
# boxes. The units take type parameters, which the reader cannot box, so they
# are boxed after elaboration. The reduced size is enough, because the flag
# reaches only the table that the build leaves out. The mutant runner fills in
# the two trees and their file lists.

[gold]
read_slang -D SYNTHESIS --keep-hierarchy --unroll-limit=100000 -G NUM_VRF=2 -G LF1_WORDS=1024 -G C2_WORDS=1024 -G LF2_WORDS=2048 -G C3_WORDS=1024 -G LF3_WORDS=1024 --top chn_lpm4_top @GOLD_FILES(rtl/lpm4.f)@ @GOLD@/dv/mutants/equiv/fakeram7_2048x39_box.sv
blackbox chn_reset_sync$* chn_fe$* chn_l1_stage$* chn_chunk_stage$* chn_delay$* chn_upd_proc$* chn_delta_buf$* chn_merge$* chn_alloc$* chn_regs_core$* chn_regs_counter$*
prep -flatten -top chn_lpm4_top
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --unroll-limit=100000 -G NUM_VRF=2 -G LF1_WORDS=1024 -G C2_WORDS=1024 -G LF2_WORDS=2048 -G C3_WORDS=1024 -G LF3_WORDS=1024 --top chn_lpm4_top @GATE_FILES(rtl/lpm4.f)@ @GOLD@/dv/mutants/equiv/fakeram7_2048x39_box.sv
blackbox chn_reset_sync$* chn_fe$* chn_l1_stage$* chn_chunk_stage$* chn_delay$* chn_upd_proc$* chn_delta_buf$* chn_merge$* chn_alloc$* chn_regs_core$* chn_regs_counter$*
prep -flatten -top chn_lpm4_top
memory_map
opt_clean

# The flag itself differs, so it is left out of the matched nets
[match chn_lpm4_top]
gold-nomatch *regs_nhport_req_write*

[strategy sat]
use sat
depth 5
