# Hold repair on global-route parasitics, without the stock cap on buffers (see hold_cts.tcl)
log_cmd estimate_parasitics -global_routing
log_cmd global_route -start_incremental
log_cmd repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -setup_margin $::env(SETUP_SLACK_MARGIN) \
  -max_buffer_percent 100 -verbose
log_cmd detailed_placement
log_cmd global_route -end_incremental
check_placement -verbose
log_cmd estimate_parasitics -global_routing
