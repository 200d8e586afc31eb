# =============================================================================
# layout_routed.tcl : timing repair on extracted wires after routing
# =============================================================================

# Sourced by the layout flow after detailed routing (POST_DETAIL_ROUTE_TCL).
# Hold padding repaired on global routes lost up to 54 ps to detailed routing
# on the output paths at BC, so setup and hold are repaired once more on the
# extracted wires of both corners, and the touched nets are routed again.
# Pins are not swapped, for the same reason as before the route.
repair_routed_timing \
  -setup_margin 0 \
  -hold_margin 5 \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -repair_args [list -skip_pin_swap] \
  -hold_args [list -skip_pin_swap]
