# gatesyn script: synth.tcl as it stands, with the inner stages written for eqcheck
# usage: gatesyn tools/eq_synth.tcl STAGES_DIR TOP OUT_DIR FILE_LIST... [NAME=VALUE...]

if {[llength $argv] < 4} {
  error "usage: gatesyn tools/eq_synth.tcl STAGES_DIR TOP OUT_DIR FILE_LIST... \[NAME=VALUE...\]"
}
set eq_stages_dir [lindex $argv 0]
set argv [lrange $argv 1 end]
set argc [llength $argv]

# The stages only guide the checker and leave the netlist as make synth builds it
rename synthesize eq_base_synthesize
proc synthesize {args} {
  eq_base_synthesize {*}$args -stages $::eq_stages_dir
}

source [file join [file dirname [info script]] synth.tcl]
