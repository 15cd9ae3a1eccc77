# Macro placement of htm_buf: 256 RAM macros of 256 x 256 bits, 16 macros a bank (eight rows of
# two 256-bit columns). Sourced by the flow before its macro placer, which then finds every macro
# placed and fixed.
#
# A macro has all its pins on one long edge, so macros stand in columns that face each other
# across a channel for cells and wires: the left macro mirrored (pins on its right edge), the
# right one as drawn (pins on its left edge). A column pair holds one 256-bit column of one bank,
# its even rows on the left and its odd rows on the right, four levels high, so the eight rows
# of a bit meet in one channel within three levels. The two column pairs of a bank stand side by
# side and pairs stand back to back, where no pins are, a few sites apart.
#
# Four tiers of eight column pairs, two above and two below a band across the middle of the core,
# which holds the write and read crossbars between the ports and the banks. Each quarter holds one
# group of four banks of the read crossbar, and banks 2q and 2q+1 (one write pair) stand side by
# side, the first two banks of a group in the tier next to the band.

set buf_macro_w 33.25
set buf_macro_h 84.0
set buf_channel 30.0
set buf_gap 0.216
set buf_band 200.0
set buf_levels 4
set buf_units 8

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x0 [expr {[$core xMin] / double($dbu)}]
set core_y0 [expr {[$core yMin] / double($dbu)}]
set core_x1 [expr {[$core xMax] / double($dbu)}]
set core_y1 [expr {[$core yMax] / double($dbu)}]

set unit_w [expr {2 * $buf_macro_w + $buf_channel + $buf_gap}]
set tier_h [expr {$buf_levels * $buf_macro_h}]
set array_w [expr {$buf_units * $unit_w}]
set array_h [expr {4 * $tier_h + $buf_band}]
if {$array_w > $core_x1 - $core_x0 || $array_h > $core_y1 - $core_y0} {
  error "htm_buf macro array of $array_w x $array_h um does not fit the core"
}

# Centred in the core. x on the site grid; y on the grid of the horizontal pin layer, so that
# every macro pin lies on a track.
proc buf_snap {value grid} {
  return [expr {round(floor($value / $grid + 1e-6)) * $grid}]
}
set left [expr {($core_x0 + $core_x1 - $array_w) / 2.0}]
set middle [expr {($core_y0 + $core_y1) / 2.0}]

# Bottom edge of each tier: 0 and 1 above the band (1 next to it), 2 and 3 below (2 next to it).
set tier_y [list \
  [expr {$middle + $buf_band / 2.0 + $tier_h}] \
  [expr {$middle + $buf_band / 2.0}] \
  [expr {$middle - $buf_band / 2.0 - $tier_h}] \
  [expr {$middle - $buf_band / 2.0 - 2 * $tier_h}]]

# Column pair of bank b, column c: tier and unit slot
proc buf_unit {bank col} {
  set group [expr {$bank / 4}]
  set inner [expr {($bank % 4) < 2}]
  set half [expr {$group % 2}]
  if {$group < 2} {
    set tier [expr {$inner ? 1 : 0}]
  } else {
    set tier [expr {$inner ? 2 : 3}]
  }
  set slot [expr {4 * $half + 2 * ($bank % 2) + $col}]
  return [list $tier $slot]
}

set placed 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  # Names keep the escapes of the netlist: g_bank\[0\].u_bank_ram...g_row\[1\].g_col\[0\]...
  if {![regexp {g_bank\\?\[(\d+)\\?\]\.u_bank_ram\..*g_row\\?\[(\d+)\\?\]\.g_col\\?\[(\d+)\\?\]} $name -> bank row col]} {
    error "htm_buf macro placement: unexpected macro $name"
  }
  lassign [buf_unit $bank $col] tier slot
  set level [expr {$row / 2}]
  set side [expr {$row % 2}]
  set x [expr {$left + $slot * $unit_w + $side * ($buf_macro_w + $buf_channel)}]
  set y [expr {[lindex $tier_y $tier] + $level * $buf_macro_h}]
  set x [buf_snap $x 0.054]
  set y [buf_snap $y 0.048]
  set orient [expr {$side == 0 ? "MY" : "R0"}]
  place_macro -macro_name $name -location [list $x $y] -orientation $orient -exact
  $inst setPlacementStatus FIRM
  incr placed
}
puts "htm_buf macro placement: $placed macros in a band of $buf_band um and channels of $buf_channel um"
