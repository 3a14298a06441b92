# spec_hist timing: clk at 50 MHz. Outside the block: 30 % of the period on
# every input and output: the event source, cfg_bank's mapping values, the
# period strobe, the readout consumer, and the two bin RAMs, whose read data
# arrives after the macro's clock-to-output time and whose address, enable
# and write data must meet its setup time.
current_design spec_hist

set clk_period 20.0
set io_pct 0.30
# Setup: jitter of the system clock plus clock-tree skew to the neighbours,
# which a block-level run cannot see: 2.5 % of the period. Hold compares
# launch and capture on the same edge, so only an on-chip-variation margin.
set clk_uncertainty_setup 0.5
set clk_uncertainty_hold 0.1
# Slew of the ideal clock before the clock tree exists.
set clk_transition 0.15
# Inputs driven by a neighbour's flop, buffer or a RAM's output driver;
# outputs load a few cell inputs or a RAM pin and a short wire (15 fF;
# sky130hd's unit is the picofarad).
set input_driver sky130_fd_sc_hd__buf_4
set input_driver_pin X
set output_load 0.015

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup $clk_uncertainty_setup [get_clocks clk]
set_clock_uncertainty -hold $clk_uncertainty_hold [get_clocks clk]
set_clock_transition $clk_transition [get_clocks clk]

set non_clock_inputs [all_inputs -no_clocks]
set_input_delay [expr {$clk_period * $io_pct}] -clock clk $non_clock_inputs
set_output_delay [expr {$clk_period * $io_pct}] -clock clk [all_outputs]
set_driving_cell -lib_cell $input_driver -pin $input_driver_pin $non_clock_inputs
set_load $output_load [all_outputs]
