# Layout hook of a unit, run by laypnr before each step of the flow.
#
# The unit's neighbours are clocked by the same tree and sit at the same corner as the unit, so
# the virtual clock of its ports takes the arrival of the unit's own tree at its registers
# (align_virtual_clocks -follow), at each corner on its own. With both corners in one mode the
# virtual clock would take its early latency from the fast corner and its late one from the slow
# corner, and every port path would be timed against a neighbour at the other corner, which no
# chip has. So each corner of HTM_CORNERS gets a mode of its own, made from the constraints that
# the step loaded, and a scene of that mode with the corner's libraries.

set htm_corners [expr {[info exists ::env(HTM_CORNERS)] ? $::env(HTM_CORNERS) : {}}]
if {[llength $htm_corners] > 1} {
  set htm_sdc $::env(OBJECTS_DIR)/htm_modes_[pid].sdc
  write_sdc $htm_sdc

  # The libraries of the flow's CORNER are read already
  foreach corner $htm_corners {
    if {$corner ne $::env(CORNER)} {
      foreach lib $::env(${corner}_LIB_FILES) {
        if {[lsearch -exact $::env(LIB_FILES) $lib] < 0} {
          read_liberty $lib
        }
      }
    }
  }
  foreach corner $htm_corners {
    read_sdc -mode $corner $htm_sdc
  }
  foreach corner $htm_corners {
    define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES)
  }
  file delete $htm_sdc

  # From the clock tree step on (tools/align_ports_cts.tcl) every mode times the tree. The steps
  # after it load constraints that say so already.
  if {[info exists ::htm_propagate_clocks] && $::htm_propagate_clocks} {
    foreach corner $htm_corners {
      set_mode $corner
      set_propagated_clock [all_clocks]
    }
  }

  # Commands of the step, and the constraints it writes, are those of the flow's corner
  set_mode $::env(CORNER)

  # Power is reported at the flow's corner. The renamed command no longer takes the redirection
  # of its output, so the wrapper opens and closes the file.
  foreach command {report_power report_power_metric} {
    if {[info commands ::$command] ne "" && [info commands ::htm_$command] eq ""} {
      rename ::$command ::htm_$command
      proc ::$command {args} [string map [list COMMAND $command] {
        set redirect {}
        set index [lsearch -regexp $args {^>>?$}]
        if {$index >= 0} {
          set redirect [lrange $args $index [expr {$index + 1}]]
          set args [lreplace $args $index [expr {$index + 1}]]
        }
        if {[lsearch -exact $args -corner] < 0 && [lsearch -exact $args -scene] < 0} {
          lappend args -corner $::env(CORNER)
        }
        if {$redirect eq ""} {
          return [uplevel 1 [list ::htm_COMMAND {*}$args]]
        }
        if {[lindex $redirect 0] eq ">>"} {
          sta::redirect_file_append_begin [lindex $redirect 1]
        } else {
          sta::redirect_file_begin [lindex $redirect 1]
        }
        set failed [catch {uplevel 1 [list ::htm_COMMAND {*}$args]} message]
        sta::redirect_file_end
        if {$failed} {
          error $message
        }
      }]
    }
  }
}

align_virtual_clocks -follow
