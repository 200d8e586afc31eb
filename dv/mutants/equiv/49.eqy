# =============================================================================
# 49.eqy : delta hand-off with the round's valid flag set in reset
# =============================================================================

# The round's valid flag is read only together with the open flag, which
# reset clears, and it takes the open flag's value on the first clock after
# reset. The hand-off is compared with the flag left out of the matched nets,
# so the proof carries the cycles after reset. Two VRFs are enough, because
# the flag is one bit whatever the VRF count.

[gold]
read_slang -D SYNTHESIS --unroll-limit=100000 -G NUM_VRF=2 --top chn_delta_offer @GOLD_FILES(rtl/lpm4.f)@
prep -flatten -top chn_delta_offer
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --unroll-limit=100000 -G NUM_VRF=2 --top chn_delta_offer @GATE_FILES(rtl/lpm4.f)@
prep -flatten -top chn_delta_offer
memory_map
opt_clean

[match chn_delta_offer]
gold-nomatch round_valid_q

[strategy sat]
use sat
depth 5
