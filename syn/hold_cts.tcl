# Hold repair after the clock tree, without the stock cap on buffers
# Every input of a unit reaches a register with a minimum delay of 0, while the clock tree delays
# the register's own clock, so wide units need more hold buffers than the stock repair allows.
log_cmd estimate_parasitics -placement
log_cmd repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -setup_margin $::env(SETUP_SLACK_MARGIN) \
  -max_buffer_percent 100 -verbose
log_cmd detailed_placement
check_placement -verbose
