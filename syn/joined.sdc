# Added to syn/htm_top.sdc for the timing of the joined netlist of make synth.

# WIDE NETS
# Synthesis leaves nets of 128 loads and more to the buffering of the layout and times them as
# buffered. The joined netlist has no such buffers, on the reset tree and on unit outputs that fan
# out into another unit either, so these nets are ideal here. Their buffer trees are not timed.
# The nets are collected first, because every change of the constraints makes the next query
# time the whole block again.
set wide_nets {}
foreach net [get_nets *] {
  if {[get_property $net fanout] >= 128} {
    lappend wide_nets $net
  }
}
set_ideal_network $wide_nets
