# Layout hook of a unit before the clock tree step: as tools/align_ports.tcl, with the clocks of
# every mode propagated, so that the repairs behind the tree time it at each corner.
set ::htm_propagate_clocks 1
source [file join [file dirname [info script]] align_ports.tcl]
