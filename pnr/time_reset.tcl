# Time the reset from the clock tree on
#
# The unit constraints leave rst_n out of timing, because before placement it
# is one unbuffered net to every control register. Placement has built its
# buffer tree by now, so we take the exception back and time the reset like
# any other input, at both corners, from here to the end of the flow.
if {[llength [get_ports -quiet rst_n]] > 0} {
  unset_path_exceptions -from [get_ports rst_n]

  # That also took the reset out of the minimum delay of the paths from an
  # input straight to an output, so it is set again here with the value of
  # the unit constraints (5% of the period and the 20 ps hold uncertainty).
  set period [get_property [get_clocks port_clk] period]
  set_min_delay -ignore_clock_latency -from [get_ports rst_n] -to [all_outputs] \
    [expr {0.05 * $period + 20}]
}
