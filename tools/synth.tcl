# Synthesis of htm_top, of one unit, or of the top level around units built apart, on ASAP7.
# Words: file list, SDC, output folder, then the library files (standard cells first, macros last).

lassign $argv file_list sdc_file out_dir
set lib_files [lrange $argv 3 end]
set top $::env(SYN_TOP)
source [file join [file dirname [info script]] report.tcl]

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
foreach param [env_words SYN_PARAMS] {
  lappend read_args -parameter $param
}
# Units built in runs of their own stay instances here
foreach module [env_words SYN_BLACKBOX] {
  lappend read_args -blackbox $module
}
read_rtl {*}$read_args {*}$sources

# Modules repeated many times inside a unit are built once, to keep the run within memory
set keep [env_words SYN_KEEP]
if {[llength $keep] > 0} {
  set_keep_hierarchy -ports {*}$keep
}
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
report_synthesis
