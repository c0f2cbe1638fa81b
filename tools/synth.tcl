# gatesyn script: one top at the slow corner, with its reports
# usage: gatesyn tools/synth.tcl TOP OUT_DIR FILE_LIST... [NAME=VALUE...]

proc need_env {name} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    error "synth.tcl: $name is not set"
  }
  return $::env($name)
}

# Words of a file list, with nested lists, include and library folders
proc read_file_list {path files_var includes_var libraries_var} {
  upvar $files_var files
  upvar $includes_var includes
  upvar $libraries_var libraries
  set handle [open $path r]
  set text [read $handle]
  close $handle
  set words {}
  foreach line [split $text "\n"] {
    regsub {(//|#).*$} $line {} line
    lappend words {*}$line
  }
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {[string match +incdir+* $word]} {
      foreach folder [lrange [split $word +] 2 end] {
        if {$folder ne ""} {
          lappend includes $folder
        }
      }
    } elseif {$word eq "-f"} {
      incr index
      read_file_list [lindex $words $index] files includes libraries
    } elseif {$word eq "-y"} {
      incr index
      lappend libraries -library_dir [lindex $words $index]
    } elseif {$word eq "-v"} {
      incr index
      lappend libraries -library_file [lindex $words $index]
    } elseif {[string match -* $word]} {
      error "synth.tcl: $path: option $word is not understood"
    } else {
      lappend files $word
    }
  }
}

if {[llength $argv] < 3} {
  error "usage: gatesyn tools/synth.tcl TOP OUT_DIR FILE_LIST... \[NAME=VALUE...\]"
}
set top [lindex $argv 0]
set out_dir [lindex $argv 1]
set files {}
set includes {}
set libraries {}
set parameters {}
foreach word [lrange $argv 2 end] {
  if {[string first = $word] > 0} {
    lappend parameters $word
  } else {
    read_file_list $word files includes libraries
  }
}

# Libraries: cells first, as they set the units, then the macros
set dont_use [need_env SYN_DONT_USE]
foreach library [need_env SYN_WC_LIBS] {
  read_liberty -dont_use $dont_use $library
}
foreach library [need_env SYN_MACRO_LIBS] {
  read_liberty $library
}
if {[info exists ::env(SYN_THREADS)]} {
  set_thread_count $::env(SYN_THREADS)
}

# Registers keep the value of the source, so that the netlist can be proved
# against the RTL register by register
set_design_rules -same_polarity -no_loops

set read_options [list -top $top]
foreach folder [lsort -unique $includes] {
  lappend read_options -include $folder
}
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
lappend read_options {*}$libraries
read_rtl {*}$read_options {*}$files

read_sdc [need_env SYN_SDC]

# Buffer trees for signals read by many register and macro pins are built
# here and not left to layout, so that the reports time the netlist as it is.
# SYN_AIM, where set, is the share of the period that the netlist is built
# for (1 by default).
set figures {pin_trees 4}
if {[info exists ::env(SYN_AIM)] && [string trim $::env(SYN_AIM)] ne ""} {
  set aim [string trim $::env(SYN_AIM)]
  if {![string is double -strict $aim] || $aim <= 0.5 || $aim > 1.0} {
    error "synth.tcl: SYN_AIM must be a share of the period above 0.5 and up to 1, not '$aim'"
  }
  lappend figures aim $aim
}
set_layout_estimate -figures $figures
synthesize

# Reports
report_results > $out_dir/results.txt
report_cell_usage -flat > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_checks -path_count 10 -digits 1 > $out_dir/setup_paths.txt
report_checks -format end -path_count 50 -digits 1 > $out_dir/setup_ends.txt
report_check_types -digits 1 > $out_dir/design_rules.txt
report_estimate > $out_dir/estimate.txt
write_netlist $out_dir/netlist.v

# Figures for the summary, one name and value a line
set cells [get_cells *]
set area 0.0
set macros 0
foreach cell $cells {
  set area [expr {$area + [get_property $cell area]}]
  if {[get_property $cell is_macro]} {
    incr macros
  }
}
set latches [all_registers -level_sensitive -cells]
set worst [worst_slack -max]
set total [total_negative_slack -max]

set handle [open $out_dir/figures.txt w]
puts $handle "top $top"
puts $handle "cells [llength $cells]"
puts $handle "macros $macros"
set registers 0
foreach register [all_registers -edge_triggered -cells] {
  if {![get_property $register is_macro]} {
    incr registers
  }
}
puts $handle "registers $registers"
puts $handle [format "area %.2f" $area]
puts $handle "latches [llength $latches]"
foreach latch $latches {
  puts $handle "latch [get_full_name $latch]"
}
if {$worst >= 1e29} {
  puts $handle "setup_wns none"
} else {
  puts $handle [format "setup_wns %.1f" $worst]
}
puts $handle [format "setup_tns %.1f" $total]
close $handle
