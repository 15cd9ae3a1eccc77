# Timing constraints of one unit synthesized alone. Times are in picoseconds.

set clk_period 2083

# CLOCK
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 60 [get_clocks clk]

# PORT BUDGETS
# Signals between units may arrive late in the cycle, so a unit port keeps 60% of it.
set data_inputs {}
foreach port [all_inputs] {
  if {[get_full_name $port] ni {clk rst_n}} {
    lappend data_inputs $port
  }
}
set_input_delay -max [expr {0.4 * $clk_period}] -clock clk $data_inputs
set_input_delay -min 20 -clock clk $data_inputs
set_output_delay -max [expr {0.4 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min 20 -clock clk [all_outputs]

# RESETS
# Before placement the reset tree is one unbuffered net, so only data pins are timed.
set_false_path -from [get_ports rst_n]
if {![info exists ::env(HTM_TIME_RESETS)] || $::env(HTM_TIME_RESETS) != 1} {
  set_false_path -to [all_registers -async_pins]
}

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
