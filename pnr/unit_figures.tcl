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

# Standard cells and macros of the routed netlist, fill and taps aside
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isCore] && [llength [$master getMTerms]] > 2} {
    incr cells
  }
}
puts $handle "cells $cells"
puts $handle "macros $macros"
close $handle
