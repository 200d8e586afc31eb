# =============================================================================
# 33.eqy : ECMP engine with the divider's done flag set in reset
# =============================================================================

# The divider's done flag is read only in the engine's divide state, which
# the engine reaches no sooner than two cycles after reset, while the flag
# clears on the first clock after reset. The engine is compared with the flag
# and the divider's done port left out of the matched nets, so the proof
# carries the cycles after reset. The other units of the engine are the same
# in both designs and are compared at their pins as black boxes.

[gold]
read_slang -D SYNTHESIS --blackboxed-module chn_ecmp_engine_set --blackboxed-module chn_ecmp_engine_rank --blackboxed-module chn_fifo --top chn_ecmp_engine @GOLD_FILES(rtl/ecmp.f)@
prep -flatten -top chn_ecmp_engine
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --blackboxed-module chn_ecmp_engine_set --blackboxed-module chn_ecmp_engine_rank --blackboxed-module chn_fifo --top chn_ecmp_engine @GATE_FILES(rtl/ecmp.f)@
prep -flatten -top chn_ecmp_engine
memory_map
opt_clean

[match chn_ecmp_engine]
gold-nomatch u_div.done_q
gold-nomatch *div_done*

[strategy sat]
use sat
depth 5
