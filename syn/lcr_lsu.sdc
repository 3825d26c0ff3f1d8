# CLOCK
# 400 MHz core clock, in the picoseconds of the ASAP7 libraries
set period 2500
# A unit without a clock port (lcr_pmp) is timed against a virtual clock of the same period.
if {[llength [get_ports -quiet clk_i]] > 0} {
  create_clock -name clk_i -period $period [get_ports clk_i]
} else {
  create_clock -name clk_i -period $period
}
set_clock_uncertainty -setup 50 [get_clocks clk_i]
set_clock_uncertainty -hold 20 [get_clocks clk_i]

# INPUTS
# Port delays are fractions of the period, so the same file constrains the block and each unit laid out alone.
# The neighbouring units launch from flops of the same clock and keep 70% of the period for the LSU.
set_input_delay -clock clk_i -max [expr {0.30 * $period}] [all_inputs -no_clocks]
set_input_delay -clock clk_i -min [expr {0.02 * $period}] [all_inputs -no_clocks]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]

# OUTPUTS
set_output_delay -clock clk_i -max [expr {0.30 * $period}] [all_outputs]
set_output_delay -clock clk_i -min 0 [all_outputs]
set_load 2.0 [all_outputs]

# RESET
# Both resets are released synchronously to clk_i outside the LSU. Their trees stay unbuffered until placement,
# so their release is left untimed here and timed by the layout from clock tree synthesis on
# (syn/reset_timing.tcl). A unit may have only one of them.
foreach reset {rst_ni presetn_i} {
  set port [get_ports -quiet $reset]
  if {[llength $port] > 0} {
    set_false_path -from $port
  }
}
