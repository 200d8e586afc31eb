# =============================================================================
# ecmp.mk : layout of the ECMP resolver on ASAP7
# =============================================================================

# The netlist comes from the project's own synthesis (SYNTH_NETLIST_FILES on
# the make command line). The resolver is laid out whole, at its full size,
# with its group and bucket tables in RAM macros.

export PLATFORM          = asap7
export DESIGN_NAME      ?= chn_ecmp_top
export DESIGN_NICKNAME   = ecmp

export SYN_DIR          := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export VERILOG_FILES     = $(SYNTH_NETLIST_FILES)
export SDC_FILE          = $(SYN_DIR)chn_ecmp.sdc
export OPENROAD_HIERARCHICAL = 0

include $(SYN_DIR)asap7.mk
