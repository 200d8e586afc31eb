# =============================================================================
# 52.eqy : hold claim taken as the larger of two equal counts
# =============================================================================

# The claim of a pool is the larger of the unmet and held page counts, and
# where the two are equal either one gives the same claim. The charge unit is
# compared whole with two VRFs, as in the reduced build. Every VRF and pool
# has its own copy of the same expression, so more VRFs add nothing.

[gold]
read_slang -D SYNTHESIS --unroll-limit=100000 -G NUM_VRF=2 --top chn_alloc_charge @GOLD_FILES(rtl/lpm4.f)@
prep -flatten -top chn_alloc_charge
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --unroll-limit=100000 -G NUM_VRF=2 --top chn_alloc_charge @GATE_FILES(rtl/lpm4.f)@
prep -flatten -top chn_alloc_charge
memory_map
opt_clean

[strategy sat]
use sat
depth 5
