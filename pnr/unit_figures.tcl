# Figures of the routed unit for its summary row, one name and value a line

set figures_path [file join $::env(REPORTS_DIR) unit_figures.txt]
set handle [open $figures_path w]

# Worst slack of each check at each corner, on the extracted wires
foreach corner {WC BC} {
  foreach {check side} {setup max hold min} {
    set slack [worst_slack -$side -corner $corner]
    if {$slack >= 1e29} {
      puts $handle "${check}_wns_$corner none"
    } else {
      puts $handle [format "%s_wns_%s %.1f" $check $corner $slack]
    }
  }
}

# Latency of the port clock in the mode of each corner, as the constraints
# of that mode give it
foreach corner {WC BC} {
  set constraints [file join $::env(REPORTS_DIR) unit_$corner.sdc]
  write_sdc -mode $corner -no_timestamp $constraints
  set early none
  set late none
  set file [open $constraints]
  foreach line [split [read $file] "\n"] {
    if {[regexp {set_clock_latency -source -(early|late) ([-0-9.]+) .*port_clk} $line -> side value]} {
      set $side [format %.1f $value]
    }
  }
  close $file
  puts $handle "port_latency_$corner $early $late"
}

# Signal nets with two or more pins and no wire
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $handle "signal_nets $signal_nets"
puts $handle "unrouted_nets $unrouted"

# Standard cells and macros of the routed netlist, fill and taps aside. Hold
# repair names its buffers hold followed by a number.
set block [ord::get_db_block]
set cells 0
set hold_buffers 0
set macros 0
set area 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isCore] && [llength [$master getMTerms]] > 2} {
    incr cells
    if {[regexp {^hold[0-9]+$} [$inst getName]]} {
      incr hold_buffers
    }
  } else {
    continue
  }
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
}
set core [$block getCoreArea]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]
puts $handle "cells $cells"
puts $handle "hold_buffers $hold_buffers"
puts $handle "macros $macros"
puts $handle [format "area_um2 %.0f" $area]
puts $handle [format "utilization_percent %.0f" [expr {100.0 * $area / $core_area}]]
close $handle
