# spec_hist timing: clk at 50 MHz. Outside the block: 30 % of the period on
# every input and output (the event source, cfg_bank's mapping values, the
# period strobe, the readout consumer, and the address, enable and write data
# of the two bin RAMs, which must meet the macros' setup time), except the
# RAMs' read data, which arrives at the macros' read timing below.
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

# Hold at the inputs: a value may change as early as its driver's minimum
# clock-to-output after the edge. The neighbours (the event source, cfg_bank,
# the period timer, the readout consumer) are not named here, so that time is
# not known: 0 ns, every input but the RAMs' read data (rst_n included, from
# the system's reset synchronizer) taken as changing at the edge itself.
set input_delay_min 0.0
# Hold at the outputs: minus the receiver's hold requirement. The receivers
# are the event source's, the readout consumer's and the status registers,
# taken as sky130hd flops: the largest hold requirement of the library's
# rising-edge flip-flops in the ss_100C_1v60 and ff_n40C_1v95 Liberty files is
# 0.901 ns (sky130_fd_sc_hd__dfstp_2, D falling, at the tables' largest clock
# transition, slow corner; at the fast corner the largest is 0.039 ns, the
# same cell). One figure serves both corners, so the larger. Falling-edge
# flops capture half a period away and set no requirement at this edge.
set flop_hold 0.901
# The bin RAMs' hold requirement on their enables, addresses and write data:
# the SRAM macros of the sky130 kit give one at their typical point only
# (1.8 V, 25 C; the files named FF and SS carry the same point and figure):
# -0.052 ns for sram_1rw1r_32_256_8 on every input pin, -0.056 ns for the
# 1 and 2 kbyte macros; the larger, -0.052 ns, so the minimum delay is
# +0.052 ns.
set macro_hold -0.052

# The bin RAMs' read data. The sky130 1rw1r macros time dout0 and dout1 from
# the falling edge of their clock (timing_type falling_edge in their Liberty
# files), so the data changes half a period after the rising edge plus the
# delay after that edge. The largest delay of the kit's 1rw1r files is
# 7.834 ns (sram_1rw1r_32_256_8_sky130_TT_1p8V_100C.lib; up to 0.654 ns at
# 0 and 25 C, 0.529 ns in the 1 and 2 kbyte macros' files): the only file at
# the slow corner's 100 C, so it sets the maximum. The smallest is 0.339 ns
# (sky130_sram_1kbyte_1rw1r_32x256_8_TT_1p8V_25C.lib): the data holds until
# that long after the falling edge, which sets the minimum.
set ram_read_edge [expr {$clk_period / 2.0}]
set ram_read_delay_max 7.834
set ram_read_delay_min 0.339
set ram_read_data [get_ports {mem0_rd_data* mem1_rd_data*}]

set non_clock_inputs [all_inputs -no_clocks]
set block_inputs [list]
foreach port $non_clock_inputs {
  if {![string match mem* [get_full_name $port]]} {
    lappend block_inputs $port
  }
}
# Outputs to the bin RAMs' pins, and to the neighbours' flops.
set mem_outputs [get_ports {mem0_* mem1_*}]
set block_outputs [list]
foreach port [all_outputs] {
  if {![string match mem* [get_full_name $port]]} {
    lappend block_outputs $port
  }
}
# -max for setup: 30 % of the period before and after the block, the RAMs'
# pins included; -min for hold, as above. The read data at the macros' read
# timing.
set_input_delay -max [expr {$clk_period * $io_pct}] -clock clk $block_inputs
set_input_delay -min $input_delay_min -clock clk $block_inputs
set_input_delay -max [expr {$ram_read_edge + $ram_read_delay_max}] -clock clk $ram_read_data
set_input_delay -min [expr {$ram_read_edge + $ram_read_delay_min}] -clock clk $ram_read_data
set_output_delay -max [expr {$clk_period * $io_pct}] -clock clk [all_outputs]
set_output_delay -min [expr {-$flop_hold}] -clock clk $block_outputs
set_output_delay -min [expr {-$macro_hold}] -clock clk $mem_outputs
set_driving_cell -lib_cell $input_driver -pin $input_driver_pin $non_clock_inputs
set_load $output_load [all_outputs]
