# cfg_bank timing: clk at 50 MHz. Outside the block: 30 % of the period on
# every input and output, for the APB master, the status sources and the
# blocks that the configuration values drive.
current_design cfg_bank

set clk_period 20.0
set io_pct 0.30
# Setup: jitter of the system clock plus clock-tree skew to the neighbours,
# which a block-level run cannot see: 2.5 % of the period. Hold compares
# launch and capture on the same edge, so only an on-chip-variation margin.
set clk_uncertainty_setup 0.5
set clk_uncertainty_hold 0.1
# Slew of the ideal clock before the clock tree exists.
set clk_transition 0.15
# Inputs driven by a neighbour's flop or buffer; outputs load a few cell
# inputs and a short wire (15 fF; sky130hd's unit is the picofarad).
set input_driver sky130_fd_sc_hd__buf_4
set input_driver_pin X
set output_load 0.015

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup $clk_uncertainty_setup [get_clocks clk]
set_clock_uncertainty -hold $clk_uncertainty_hold [get_clocks clk]
set_clock_transition $clk_transition [get_clocks clk]

# Hold at the inputs: a value may change as early as its driver's minimum
# clock-to-output after the edge. The neighbours (the APB master and the
# status sources) are not named here, so that time is not known: 0 ns, every
# input (rst_n included, from the system's reset synchronizer) taken as
# changing at the edge itself.
set input_delay_min 0.0
# Hold at the outputs: minus the receiver's hold requirement. The receivers
# are the APB master's registers and the blocks that the configuration values
# and the interrupt drive, taken as sky130hd flops: the largest hold
# requirement of the library's rising-edge flip-flops in the ss_100C_1v60 and
# ff_n40C_1v95 Liberty files is 0.901 ns (sky130_fd_sc_hd__dfstp_2, D falling,
# at the tables' largest clock transition, slow corner; at the fast corner the
# largest is 0.039 ns, the same cell). One figure serves both corners, so the
# larger. Falling-edge flops capture half a period away and set no requirement
# at this edge.
set flop_hold 0.901

set non_clock_inputs [all_inputs -no_clocks]
# -max for setup: 30 % of the period before and after the block; -min for
# hold, as above.
set_input_delay -max [expr {$clk_period * $io_pct}] -clock clk $non_clock_inputs
set_input_delay -min $input_delay_min -clock clk $non_clock_inputs
set_output_delay -max [expr {$clk_period * $io_pct}] -clock clk [all_outputs]
set_output_delay -min [expr {-$flop_hold}] -clock clk [all_outputs]
set_driving_cell -lib_cell $input_driver -pin $input_driver_pin $non_clock_inputs
set_load $output_load [all_outputs]
