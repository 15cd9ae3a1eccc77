# Report sections of a synthesized or assembled netlist, read by scripts/check_synth.py.

proc env_words {name} {
  if {![info exists ::env($name)]} {
    return {}
  }
  set words {}
  foreach word [split $::env($name)] {
    if {$word ne ""} {
      lappend words $word
    }
  }
  return $words
}

# First level of an instance name: u_qm for u_qm.u_table.x or u_qm/u_table/x, top for the rest
proc unit_of {name} {
  set first [lindex [split $name "./"] 0]
  if {[string match "u_*" $first] && $first ne $name} {
    return $first
  }
  return top
}

proc report_synthesis {{results 1}} {
  if {$results} {
    puts "#### RESULTS"
    report_results
  }

  puts "#### WORST SETUP SLACK"
  puts "worst_setup_slack_ps [worst_slack -max]"
  puts "total_negative_slack_ps [total_negative_slack -max]"

  # Worst endpoint of each unit, from register data pins and output ports
  array set unit_slack {}
  array set unit_pin {}
  foreach pin [concat [all_registers -data_pins] [all_outputs]] {
    set slack [get_property $pin slack_max]
    set unit [unit_of [get_full_name $pin]]
    if {![info exists unit_slack($unit)] || $slack < $unit_slack($unit)} {
      set unit_slack($unit) $slack
      set unit_pin($unit) $pin
    }
  }

  # Cells, flops and macros of each unit
  array set unit_cells {}
  array set unit_flops {}
  array set unit_macros {}
  set macros 0
  foreach cell [get_cells *] {
    set unit [unit_of [get_full_name $cell]]
    incr unit_cells($unit)
    if {[get_property $cell is_macro] || [get_property $cell is_memory]} {
      incr unit_macros($unit)
      incr macros
    }
  }
  set flops 0
  foreach cell [all_registers -cells] {
    if {[get_property $cell is_macro] || [get_property $cell is_memory]} {
      continue
    }
    incr unit_flops([unit_of [get_full_name $cell]])
    incr flops
  }

  puts "#### WORST PATHS BY UNIT"
  foreach unit [lsort [array names unit_cells]] {
    foreach count {unit_flops unit_macros} {
      if {![info exists ${count}($unit)]} {
        set ${count}($unit) 0
      }
    }
    if {[info exists unit_pin($unit)]} {
      set slack [format %.1f $unit_slack($unit)]
      set endpoint [get_full_name $unit_pin($unit)]
    } else {
      set slack none
      set endpoint none
    }
    puts [format "unit %-10s worst_slack_ps %10s cells %8d flops %7d macros %4d endpoint %s" $unit $slack \
          $unit_cells($unit) $unit_flops($unit) $unit_macros($unit) $endpoint]
  }
  foreach unit [lsort [array names unit_pin]] {
    puts "--- path of $unit"
    report_checks -to $unit_pin($unit)
  }

  puts "#### COUNTS"
  puts "cells [llength [get_cells *]]"
  puts "flops $flops"
  puts "macros $macros"

  puts "#### CELL USAGE"
  report_cell_usage -flat
  puts "#### END"
}
