# Layout constraints of one unit. Times are in picoseconds.

set clk_period 2083

# CLOCKS
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# The neighbours of a unit are clocked by the same tree, so its ports are timed against a virtual
# clock that carries that tree's insertion delay. Without it every input would miss hold by the
# whole insertion delay of the unit's own tree.
# The layout run replaces both latencies by the arrival of the unit's own tree at its registers,
# at every step. The values here stand for a small unit's tree, whose earliest leaf at the fast
# corner was about 111 ps in htm_csr.
create_clock -name clk_ports -period $clk_period
set_clock_latency -source -min 110 [get_clocks clk_ports]
set_clock_latency -source -max 200 [get_clocks clk_ports]
set_clock_uncertainty -setup 60 [get_clocks clk_ports]
set_clock_uncertainty -hold 20 [get_clocks clk_ports]

# PORT BUDGETS
# Signals between units may arrive late in the cycle, so a unit port keeps 60% of it.
set data_inputs {}
foreach port [all_inputs] {
  if {[get_full_name $port] ne "clk"} {
    lappend data_inputs $port
  }
}
set_input_delay -max [expr {0.4 * $clk_period}] -clock clk_ports $data_inputs
set_input_delay -min 20 -clock clk_ports $data_inputs
set_output_delay -max [expr {0.4 * $clk_period}] -clock clk_ports [all_outputs]
set_output_delay -min 20 -clock clk_ports [all_outputs]

# RESETS
# rst_n is released synchronously at the top level and reaches the asynchronous pins, which are
# timed (recovery and removal) on the buffered tree.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
