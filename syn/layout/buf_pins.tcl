# Pin regions of htm_buf, sourced after the floorplan. The crossbars sit in the band across the
# middle of the core (buf_macros.tcl), so every port goes to the left or right edge beside the band:
# the ingress ports 0-3, the outputs 0-3 and the read requests of the banks of the left half on the
# left, the others on the right. rst_n and clk enter at the middle of the left edge.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set middle [expr {([$die yMin] + [$die yMax]) / 2.0 / $dbu}]
set reach 400.0
set span "[format %.2f [expr {$middle - $reach}]]-[format %.2f [expr {$middle + $reach}]]"

# NUM_PORTS 8, 9 outputs, 16 banks; widths of htm_defs.vh at the default size
set cell_w 15
set data_w 512
set index_w 11
set out_w 4
set tag_w 4

proc buf_bits {name from count} {
  set bits {}
  for {set i $from} {$i < $from + $count} {incr i} {
    lappend bits "$name\[$i\]"
  }
  return $bits
}

set sides {left {} right {}}
for {set p 0} {$p < 8} {incr p} {
  set side [expr {$p < 4 ? "left" : "right"}]
  dict lappend sides $side "ing_buf_wr_valid\[$p\]"
  dict set sides $side [concat [dict get $sides $side] \
    [buf_bits ing_buf_wr_cell [expr {$p * $cell_w}] $cell_w] \
    [buf_bits ing_buf_wr_data [expr {$p * $data_w}] $data_w]]
}
for {set o 0} {$o < 9} {incr o} {
  set side [expr {$o < 4 ? "left" : "right"}]
  dict lappend sides $side "buf_rd_ret_valid\[$o\]"
  dict set sides $side [concat [dict get $sides $side] \
    [buf_bits buf_rd_ret_tag [expr {$o * $tag_w}] $tag_w] \
    [buf_bits buf_rd_ret_data [expr {$o * $data_w}] $data_w]]
}
# Banks of the left half: groups 0 and 2 (buf_macros.tcl)
for {set b 0} {$b < 16} {incr b} {
  set side [expr {(($b / 4) % 2) == 0 ? "left" : "right"}]
  dict lappend sides $side "rd_buf_rd_valid\[$b\]"
  dict set sides $side [concat [dict get $sides $side] \
    [buf_bits rd_buf_rd_index [expr {$b * $index_w}] $index_w] \
    [buf_bits rd_buf_rd_out [expr {$b * $out_w}] $out_w] \
    [buf_bits rd_buf_rd_tag [expr {$b * $tag_w}] $tag_w]]
}
dict lappend sides left rst_n clk

foreach side {left right} {
  set names [dict get $sides $side]
  puts "htm_buf pins: [llength $names] on the $side edge at $span um"
  set_io_pin_constraint -pin_names $names -region $side:$span
}
