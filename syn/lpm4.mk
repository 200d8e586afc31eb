# =============================================================================
# lpm4.mk : layout of the reduced lpm4 on ASAP7
# =============================================================================

# The netlist comes from the project's own synthesis (SYNTH_NETLIST_FILES on
# the make command line). The reduced build has 2 VRFs and pools at 1/16:
# NUM_VRF=2 LF1_WORDS=1024 C2_WORDS=1024 LF2_WORDS=2048 C3_WORDS=1024
# LF3_WORDS=1024. Synthesis keeps the units as modules of their own, so
# that each can be proven equal to its RTL apart, and the router takes the
# netlist flat.

export PLATFORM          = asap7
export DESIGN_NAME      ?= chn_lpm4_top
export DESIGN_NICKNAME   = lpm4

export SYN_DIR          := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export VERILOG_FILES     = $(SYNTH_NETLIST_FILES)
export SDC_FILE          = $(SYN_DIR)chn_lpm.sdc
export OPENROAD_HIERARCHICAL = 0

# Without a skew limit, clock tree synthesis and the timing repairs after it
# spend skew on setup, and the flops' clock spread beyond the port clock span
# of the SDC. The limit bounds the skew, not the tree's depth.
export CTS_ARGS          = -sink_clustering_enable -repair_clock_nets -max_skew 80

include $(SYN_DIR)asap7.mk
