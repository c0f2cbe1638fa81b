# Constraints for one unit of the block at 533 MHz (times in ps, loads in fF)

set clock_period 1876
set clock_port clk

# Clocks
# Port delays refer to a virtual clock of the same period, so that they count
# from the clock edge at the registers, where the neighbouring unit launches
# and captures them, and not from the clock's source. Layout times each corner
# in a mode of its own, where this clock follows that corner's tree.
create_clock -name port_clk -period $clock_period
if {[llength [get_ports -quiet $clock_port]] > 0} {
  create_clock -name core_clk -period $clock_period [get_ports $clock_port]
  set data_inputs [all_inputs -no_clocks]
} else {
  # A cell without a clock of its own gets what the port delays leave
  set data_inputs [all_inputs]
}

# The ideal clock of synthesis has no skew, so we keep some room for the tree
set setup_uncertainty 40
set hold_uncertainty 20
set_clock_uncertainty -setup $setup_uncertainty [all_clocks]
set_clock_uncertainty -hold $hold_uncertainty [all_clocks]

# Port budget
# A neighbouring unit launches from its own register and may add logic, so
# inputs arrive at 30% of the period and outputs are due 30% before its end.
# The early side assumes a fast clock-to-output of 2% of the period, which
# every output must also give to the next unit.
set input_max [expr {0.30 * $clock_period}]
set input_min [expr {0.02 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {-0.02 * $clock_period}]

# A unit whose ports meet registers in its parent may give all four port
# delays in ps instead, as name=value pairs in UNIT_PORT_DELAYS
if {[info exists ::env(UNIT_PORT_DELAYS)] && [string trim $::env(UNIT_PORT_DELAYS)] ne ""} {
  set port_delays [dict create]
  foreach setting $::env(UNIT_PORT_DELAYS) {
    if {![regexp {^(input_max|input_min|output_max|output_min)=(-?[0-9.]+)$} $setting -> name value]} {
      error "UNIT_PORT_DELAYS: cannot read '$setting'"
    }
    dict set port_delays $name $value
  }
  foreach name {input_max input_min output_max output_min} {
    if {![dict exists $port_delays $name]} {
      error "UNIT_PORT_DELAYS: $name is missing"
    }
    set $name [dict get $port_delays $name]
  }
}

set_input_delay -max $input_max -clock port_clk $data_inputs
set_input_delay -min $input_min -clock port_clk $data_inputs
set_output_delay -max $output_max -clock port_clk [all_outputs]
set_output_delay -min $output_min -clock port_clk [all_outputs]

# Gated clock outputs
# A gated clock leaves the unit as the clock of its user's registers, where
# its hold is checked against that tree. As a data output here it would have
# to stay past the port clock's edge, which a clock never does, so we take it
# out of hold timing and keep its setup check.
if {[llength [get_ports -quiet gclk]] > 0} {
  set_false_path -hold -to [get_ports gclk]
}

# Drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# Reset
# The synchronous reset reaches every control register of the block through
# a tree that layout builds and times, so before placement it is left out of
# setup timing. Timed here as one unbuffered net to some 600,000 registers,
# it was the worst path of the whole block and pulled every other path off
# its target.
if {[llength [get_ports -quiet rst_n]] > 0} {
  set_false_path -from [get_ports rst_n]
}
