# Layout constraints of one unit. Times are in picoseconds.

set clk_period 2083

# CLOCKS
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# The neighbours of a unit are clocked by the same tree, so its ports are timed against a virtual
# clock that carries that tree's insertion delay. Without it every input would miss hold by the
# whole insertion delay of the unit's own tree.
# The minimum is the earliest leaf of a unit's own tree at the fast corner (about 111 ps in
# htm_csr). At 90 ps a path from an input straight to an output (PADDR to csr_sch_addr) needed
# 90 ps of hold buffers within a setup budget of 20% of the cycle, and its repair fell short.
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
