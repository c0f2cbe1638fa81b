# Hold repair past the flow's buffer cap
#
# The flow's hold repair stops once its buffers reach a fifth of the cells.
# In the RAM units, the receive adapter and the escalation queue nearly every
# register sits on a port path, and each of these paths needs hold buffers
# against the late latency of the port clock, so the repair stopped at the
# cap with hundreds of ends still missing hold.
# We repair hold once more here with the cap lifted.
estimate_parasitics -placement
repair_timing -hold -setup_margin $::env(SETUP_SLACK_MARGIN) -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
