# Timing constraints of htm_top. Times are in picoseconds, the unit of the ASAP7 libraries.

set clk_period 2083

# CLOCK
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 60 [get_clocks clk]

# PORT BUDGETS
# The neighbours register every port, so a port keeps 70% of the cycle on the block side.
set in_max [expr {0.3 * $clk_period}]
set in_min 20
set out_max [expr {0.3 * $clk_period}]
set out_min 20

set data_inputs [get_ports {
  s_axis_tdata* s_axis_tkeep* s_axis_tlast* s_axis_tuser* s_axis_tvalid*
  m_axis_tready* pkt_axis_tready circuit_ready* circuit_down* timebase_ns*
  PSEL PENABLE PWRITE PADDR* PWDATA* PSTRB* PPROT*
}]

set_input_delay -max $in_max -clock clk $data_inputs
set_input_delay -min $in_min -clock clk $data_inputs
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

# RESETS
# Before placement the reset tree is one unbuffered net, so only data pins are timed.
# Layout sets HTM_TIME_RESETS to 1 once the tree is buffered.
set_false_path -from [get_ports rst_n]
if {![info exists ::env(HTM_TIME_RESETS)] || $::env(HTM_TIME_RESETS) != 1} {
  set_false_path -to [all_registers -async_pins]
}

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
