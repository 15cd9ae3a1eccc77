# Timing of the whole block from the netlists of its units and of its top level, as written.
# Words: SDC, then the netlist files, then -- and the library files (standard cells first, macros last).

set split [lsearch -exact $argv --]
set sdc_file [lindex $argv 0]
set netlists [lrange $argv 1 [expr {$split - 1}]]
set lib_files [lrange $argv [expr {$split + 1}] end]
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
read_sdc $sdc_file

# REPORTS
report_synthesis 0
