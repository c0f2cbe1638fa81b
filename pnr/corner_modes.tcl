# A timing mode for each corner
#
# The flow sources this file at the start of every step, before it reads the
# libraries. Its own corners would be two scenes of one mode, and a virtual
# clock has one latency in a mode, so the port clock that follows the clock
# tree would span the fast corner's earliest arrival and the slow corner's
# latest. We read the libraries here instead and give each corner a mode and
# scene of its own, and every constraint file that the step reads goes into
# both modes. The port clock then follows each corner's tree on its own.

set platform_hook [file join $::env(PLATFORM_DIR) liberty_suppressions.tcl]
if {[file exists $platform_hook]} {
  source $platform_hook
}

# The flow sources this within a procedure, so the corner list is global
set ::corner_names $::env(CORNERS)

# Libraries, each file once, in the order of the corners
set read_files {}
foreach corner $::corner_names {
  foreach library $::env([string toupper $corner]_LIB_FILES) {
    if {$library ni $read_files} {
      read_liberty $library
      lappend read_files $library
    }
  }
}

# Modes and scenes
foreach corner $::corner_names {
  set_mode $corner
  define_scene $corner -mode $corner -liberty $::env([string toupper $corner]_LIB_FILES)
}

# The flow's library step finds nothing left to read. The corner list comes
# back once the constraints are in, for the flow's reports by corner.
set ::env(CORNERS) ""
set ::env(LIB_FILES) ""

# Constraints into every mode
proc read_sdc_into_modes {command code result operation} {
  if {$code != 0 || [lsearch -exact $command -mode] >= 0} {
    return
  }
  set current [sta::cmd_mode_name]
  foreach mode [get_modes] {
    set name [get_name $mode]
    if {$name ne $current} {
      read_sdc -mode $name [lindex $command end]
    }
  }
  set ::env(CORNERS) $::corner_names
}
trace add execution read_sdc leave read_sdc_into_modes
