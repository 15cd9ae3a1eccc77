# Synthesis of htm_top on ASAP7.
# Words: file list, SDC, output folder, then the library files (standard cells first, macros last).

lassign $argv file_list sdc_file out_dir
set lib_files [lrange $argv 3 end]
set top $::env(SYN_TOP)

# LIBRARIES
foreach lib $lib_files {
  read_liberty $lib
}
set_dont_use [split $::env(SYN_DONT_USE)]

# SOURCES
set sources {}
set includes {}
set handle [open $file_list r]
foreach word [split [read $handle]] {
  if {$word eq ""} {
    continue
  } elseif {[string match "+incdir+*" $word]} {
    lappend includes [string range $word 8 end]
  } else {
    lappend sources $word
  }
}
close $handle

set read_args [list -top $top]
foreach dir $includes {
  lappend read_args -include $dir
}
# Parameter overrides of the top, such as NUM_PORTS=4
if {[info exists ::env(SYN_PARAMS)]} {
  foreach param [split $::env(SYN_PARAMS)] {
    if {$param ne ""} {
      lappend read_args -parameter $param
    }
  }
}
read_rtl {*}$read_args {*}$sources
set_thread_count $::env(SYN_THREADS)
set_design_rules -same_polarity
set_reset_inputs rst_n
read_sdc $sdc_file

# BUILD
if {[info exists ::env(SYN_STAGES)] && $::env(SYN_STAGES) ne ""} {
  synthesize -effort $::env(SYN_EFFORT) -stages $::env(SYN_STAGES)
} else {
  synthesize -effort $::env(SYN_EFFORT)
}
write_netlist $out_dir/$top.v

# REPORTS
puts "#### RESULTS"
report_results

puts "#### WORST SETUP SLACK"
puts "worst_setup_slack_ps [worst_slack -max]"
puts "total_negative_slack_ps [total_negative_slack -max]"

# Worst endpoint of each unit, from register data pins and output ports.
puts "#### WORST PATHS BY UNIT"
array set unit_slack {}
array set unit_pin {}
foreach pin [concat [all_registers -data_pins] [all_outputs]] {
  set slack [get_property $pin slack_max]
  set name [get_full_name $pin]
  set unit [lindex [split $name "."] 0]
  if {![string match "u_*" $unit]} {
    set unit "top"
  }
  if {![info exists unit_slack($unit)] || $slack < $unit_slack($unit)} {
    set unit_slack($unit) $slack
    set unit_pin($unit) $pin
  }
}
foreach unit [lsort [array names unit_slack]] {
  puts [format "unit %-10s worst_slack_ps %10.1f endpoint %s" $unit $unit_slack($unit) \
        [get_full_name $unit_pin($unit)]]
}
foreach unit [lsort [array names unit_slack]] {
  puts "--- path of $unit"
  report_checks -to $unit_pin($unit)
}

puts "#### COUNTS"
set macros 0
foreach cell [get_cells *] {
  if {[get_property $cell is_macro] || [get_property $cell is_memory]} {
    incr macros
  }
}
puts "cells [llength [get_cells *]]"
puts "flops [expr {[llength [all_registers -cells]] - $macros}]"
puts "macros $macros"

puts "#### CELL USAGE"
report_cell_usage -flat
puts "#### END"
