# Timing of the whole block from the netlists of its units and of its top level, as written.
# Words: the SDC files, --, the netlist files, --, the library files (standard cells first, macros last).

set first [lsearch -exact $argv --]
set second [lsearch -exact -start [expr {$first + 1}] $argv --]
set sdc_files [lrange $argv 0 [expr {$first - 1}]]
set netlists [lrange $argv [expr {$first + 1}] [expr {$second - 1}]]
set lib_files [lrange $argv [expr {$second + 1}] end]
set top $::env(SYN_TOP)
source [file join [file dirname [info script]] report.tcl]

# LIBRARIES
foreach lib $lib_files {
  read_liberty $lib
}

# NETLISTS
read_rtl -top $top {*}$netlists
set_thread_count $::env(SYN_THREADS)
link_design -as_written $top
foreach sdc_file $sdc_files {
  read_sdc $sdc_file
}

# REPORTS
report_synthesis 0
