# Hold repair past the flow's buffer cap
#
# The RAM macros ask 50 ps of hold on every pin. In the soft hold RAM nearly
# all of its 2,048 write data bits and its address run from a port straight to
# the macro pins, and each needs some 70 ps of buffers at the fast corner. The
# flow's hold repair stops at its cap on hold buffers, which for a unit of 9
# cells after synthesis is far below that, and left 963 ends short. We repair
# hold once more here, after the clock tree, with the cap lifted.
estimate_parasitics -placement
repair_timing -hold -setup_margin $::env(SETUP_SLACK_MARGIN) -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
