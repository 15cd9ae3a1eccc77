# Layout constraints of htm_top. Times are in picoseconds.

set clk_period 2083

# CLOCKS
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# The neighbours of the block register every port on the same chip clock, so the ports are timed
# against a virtual clock whose source latency stands for their insertion delay. An ideal virtual
# clock would take the whole insertion delay of the block's own tree out of the output budgets.
# The minimum is the earliest leaf of a tree like the block's own at the fast corner. A smaller one
# fills every input with hold buffers, which then cost the deep input paths their setup slack.
create_clock -name clk_io -period $clk_period
set_clock_latency -source -min 150 [get_clocks clk_io]
set_clock_latency -source -max 200 [get_clocks clk_io]
set_clock_uncertainty -setup 60 [get_clocks clk_io]
set_clock_uncertainty -hold 20 [get_clocks clk_io]

# PORT BUDGETS
# A neighbour keeps 30% of the cycle on its side of each port, as in synthesis.
set data_inputs {}
foreach port [all_inputs] {
  if {[get_full_name $port] ne "clk"} {
    lappend data_inputs $port
  }
}
set in_max [expr {0.3 * $clk_period}]
set in_min 20
set out_max [expr {0.3 * $clk_period}]
set out_min 20

set_input_delay -max $in_max -clock clk_io $data_inputs
set_input_delay -min $in_min -clock clk_io $data_inputs
set_output_delay -max $out_max -clock clk_io [all_outputs]
set_output_delay -min $out_min -clock clk_io [all_outputs]

# RESETS
# rst_n reaches only the asynchronous pins of the reset synchronizer, whose recovery and removal
# are timed like any input. The synchronized reset is timed on its buffered tree.

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
