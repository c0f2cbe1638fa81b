# Hold repair past the flow's buffer cap, on the global routes
#
# The RAM macros ask 50 ps of hold on every pin. In the soft hold RAM nearly
# all of its 2,048 write data bits and its address run from a port straight to
# the macro pins, and each needs some 70 ps of buffers at the fast corner. On
# the placement's estimates these paths meet hold after the clock tree, and
# on the global routes the flow's repair stops at its cap on hold buffers,
# which for a unit of 9 cells after synthesis is far below what they need,
# and left 963 ends short. We repair hold once more here, after the flow's own
# repair on the global routes, with the cap lifted, and route the changed nets.
global_route -start_incremental
estimate_parasitics -global_routing
repair_timing -hold -setup_margin $::env(SETUP_SLACK_MARGIN) -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
global_route -end_incremental

# The guides were written before this hook
estimate_parasitics -global_routing
write_guides $::env(RESULTS_DIR)/route.guide
