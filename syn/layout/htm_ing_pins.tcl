# Pin constraints of htm_ing, sourced after the floorplan (IO_CONSTRAINTS). The clock
# enters at the middle of the top edge, so that its tree starts half a side from the
# core's centre and not at a corner of the die, and every level of the tree is shorter.
set htm_block [ord::get_db_block]
set htm_die [$htm_block getDieArea]
set htm_dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set htm_mid [expr {([$htm_die xMin] + [$htm_die xMax]) / 2.0 / $htm_dbu}]
set_io_pin_constraint -pin_names clk \
  -region top:[format %.3f [expr {$htm_mid - 2.0}]]-[format %.3f [expr {$htm_mid + 2.0}]]
