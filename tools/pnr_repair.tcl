# Timing repair on the routed wires

# The flow's last repair (POST_DETAIL_ROUTE_TCL runs after detailed route) times the estimate of
# the global route, and its hold repair stops at 20 % more cells, which left hold misses of up to
# 80 ps at ports and RAM macros of pin-dense units. repair_routed_timing times the extracted wires,
# routes its changes and keeps a round only where it gains.

set margin 0
if {[info exists ::env(HOLD_SLACK_MARGIN)] && $::env(HOLD_SLACK_MARGIN) ne ""} {
  set margin $::env(HOLD_SLACK_MARGIN)
}
repair_routed_timing -hold_margin $margin \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -hold_args {-max_buffer_percent 100}
