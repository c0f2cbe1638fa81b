# Time the reset from the clock tree on
#
# The unit constraints leave rst_n out of timing, because before placement it
# is one unbuffered net to every control register. Placement has built its
# buffer tree by now, so we take the exception back and time the reset like
# any other input, in the mode of each corner, from here to the end of the
# flow.
if {[llength [get_ports -quiet rst_n]] > 0} {
  foreach mode [get_modes] {
    set_mode [get_name $mode]
    unset_path_exceptions -from [get_ports rst_n]
  }
}
