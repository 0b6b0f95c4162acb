# Setup and hold repair on extracted wires after detailed routing, sourced by
# the flow's detailed routing step (POST_DETAIL_ROUTE_TCL, set by
# syn/pnr.mk). The steps before it time estimated wires only, and their hold
# repair stops at a cap of added buffers that a unit of many ports reaches.
repair_routed_timing \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -hold_args {-max_buffer_percent 100}
