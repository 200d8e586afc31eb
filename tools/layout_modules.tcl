# =============================================================================
# layout_modules.tcl : keep unit modules whole through the layout
# =============================================================================

# Sourced by the layout flow before the floorplan (PRE_FLOORPLAN_TCL). Steps
# give the units no new ports and keep buffers, trees and new logic to one
# side of each port, and the copies of a module get the same cells, so the
# routed netlist can be cut along the units and each copy proven once.
set_opt_config -keep_module_ports 1 -share_modules 1
