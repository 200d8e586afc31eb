# =============================================================================
# lpm6.mk : layout of the reduced IPv6 engine on ASAP7
# =============================================================================

# The netlist comes from the project's own synthesis (SYNTH_NETLIST_FILES on
# the make command line). The reduced build has 2 VRFs and every pool at
# 1/16 (NUM_VRF=2 POOL_SHIFT=4). Synthesis keeps the units as modules of
# their own, so that each can be proven equal to its RTL apart, and the
# router takes the netlist flat.

export PLATFORM          = asap7
export DESIGN_NAME      ?= chn_lpm6_top
export DESIGN_NICKNAME   = lpm6

export SYN_DIR          := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export VERILOG_FILES     = $(SYNTH_NETLIST_FILES)
export SDC_FILE          = $(SYN_DIR)chn_lpm6.sdc
export OPENROAD_HIERARCHICAL = 0

include $(SYN_DIR)asap7.mk
