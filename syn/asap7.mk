# =============================================================================
# asap7.mk : layout settings shared by every block on ASAP7
# =============================================================================

# Included by the config of each block after its names and SDC.

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER            = WC
export CORNERS           = WC BC
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# RAM macros
# -----------------------------------------------------------------------------

export ADDITIONAL_LEFS   = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS   = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export GDS_ALLOW_EMPTY   = fake.*
export MACRO_PLACE_HALO  = 2 2

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.55

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------

# Hold is repaired with a margin on global routes, because detailed routing
# took up to 54 ps of hold slack from the output paths at BC (and up to 21 ps
# from inner paths). An 80 ps margin broke setup inside the register block,
# so the rest is repaired on the extracted wires after routing.
export SETUP_SLACK_MARGIN = 0
export HOLD_SLACK_MARGIN  = 30

# Pin swapping rebuilds cones of logic that the equivalence check of the
# routed netlist then has to find again, so it is left out.
export SKIP_PIN_SWAP      = 1

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

# Worst setup and hold path and clock latency at each corner
export POST_FINAL_REPORT_TCL = $(SYN_DIR)corner_report.tcl
