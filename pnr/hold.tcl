# Hold repair past the buffer limit

# Every input that reaches a register needs a buffer chain to meet the ports' 30 ps minimum
# delay at the fast corner, which is more buffers than the default share of the design.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -setup_margin $::env(SETUP_SLACK_MARGIN) \
  -max_buffer_percent 100 -verbose
detailed_placement
check_placement
