# =============================================================================
# 26.eqy : lpm4 top with the tied-off next-hop port write
# =============================================================================

# Without RPF the resolve stage holds no next-hop-to-port table, so the write
# flag of that port drives nothing in the lpm4 build. Units other than the
# registers and resolve are the same in both designs and are compared at their
# pins as black boxes. The mutant runner fills in the two trees and their file
# lists.

[gold]
read_slang -D SYNTHESIS --unroll-limit=100000 --blackboxed-module chn_reset_sync --blackboxed-module chn_fe --blackboxed-module chn_l1_stage --blackboxed-module chn_chunk_stage --blackboxed-module chn_delay --blackboxed-module chn_upd_proc --blackboxed-module chn_delta_buf --blackboxed-module chn_merge --blackboxed-module chn_alloc --top chn_lpm4_top @GOLD_FILES(rtl/lpm4.f)@ @GOLD@/dv/mutants/equiv/fakeram7_2048x39_box.sv
prep -flatten -top chn_lpm4_top
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --unroll-limit=100000 --blackboxed-module chn_reset_sync --blackboxed-module chn_fe --blackboxed-module chn_l1_stage --blackboxed-module chn_chunk_stage --blackboxed-module chn_delay --blackboxed-module chn_upd_proc --blackboxed-module chn_delta_buf --blackboxed-module chn_merge --blackboxed-module chn_alloc --top chn_lpm4_top @GATE_FILES(rtl/lpm4.f)@ @GOLD@/dv/mutants/equiv/fakeram7_2048x39_box.sv
prep -flatten -top chn_lpm4_top
memory_map
opt_clean

# The flag itself differs, so it is left out of the matched nets
[match chn_lpm4_top]
gold-nomatch *regs_nhport_req_write*

[strategy sat]
use sat
depth 5
