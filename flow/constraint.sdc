# nibble-scrub timing: clk at 50 MHz. Outside the block: 30 % of the period on
# every client input and output and on the memory outputs, 50 % on mem_rdata
# (the SRAM macro's access time). No timing exceptions.
current_design nibble_scrub

set clk_period 20.0
set io_pct 0.30
set macro_pct 0.50
# Setup: jitter of the system clock plus clock-tree skew between this block
# and its neighbours, which a block-level run cannot see: 2.5 % of the period.
# Hold compares launch and capture on the same edge, so jitter cancels and
# only a margin for on-chip variation of the clock tree remains.
set clk_uncertainty_setup 0.5
set clk_uncertainty_hold 0.1
# Slew of an ideal clock before the clock tree exists, about what a
# sky130hd clock buffer gives; after clock-tree synthesis the real one is used.
set clk_transition 0.15
# Every input is driven by a neighbour's flop or buffer: a medium-strength
# buffer of the same library stands in for it.
set input_driver sky130_fd_sc_hd__buf_4
set input_driver_pin X
# Every output drives a few cell inputs and a short wire in the neighbouring
# block or the SRAM macro's pins: 15 fF (sky130hd's unit is the picofarad).
set output_load 0.015

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup $clk_uncertainty_setup [get_clocks clk]
set_clock_uncertainty -hold $clk_uncertainty_hold [get_clocks clk]
set_clock_transition $clk_transition [get_clocks clk]

# Inputs from the clients and the SRAM macro's read data; every non-clock
# input is one or the other.
set mem_inputs [list]
set client_inputs [list]
foreach port [all_inputs -no_clocks] {
  if {[string match mem_rdata* [get_full_name $port]]} {
    lappend mem_inputs $port
  } else {
    lappend client_inputs $port
  }
}
# Outputs to the SRAM macro's pins, and to the clients' flops.
set mem_outputs [get_ports {mem_en mem_we mem_addr* mem_wdata*}]
set client_outputs [list]
foreach port [all_outputs] {
  if {![string match mem_* [get_full_name $port]]} {
    lappend client_outputs $port
  }
}

# Hold at the inputs: a value may change as early as the driver's minimum
# clock-to-output after the edge. Neither the clients' blocks nor the SRAM
# macro are named here, so that time is not known: 0 ns, the value taken as
# changing at the edge itself (rst_n included, from the system's reset
# synchronizer).
set input_delay_min 0.0
# Hold at the outputs: minus the receiver's hold requirement. A client
# captures in sky130hd flops: the largest hold requirement of the library's
# rising-edge flip-flops in the ss_100C_1v60 and ff_n40C_1v95 Liberty files is
# 0.901 ns (sky130_fd_sc_hd__dfstp_2, D falling, at the tables' largest clock
# transition, slow corner; at the fast corner the largest is 0.039 ns, the
# same cell). One figure serves both corners, so the larger. Falling-edge
# flops capture half a period away and set no requirement at this edge.
set flop_hold 0.901
# The SRAM macro's hold requirement on its enables, address and write data:
# the SRAM macros of the sky130 kit give one at their typical point only
# (1.8 V, 25 C; the files named FF and SS carry the same point and figure):
# -0.052 ns for sram_1rw1r_32_256_8 on every input pin, -0.056 ns for the
# 1 and 2 kbyte macros; the larger, -0.052 ns, so the minimum delay is
# +0.052 ns.
set macro_hold -0.052

# -max for setup: 30 % of the period before and after the block on the client
# ports and the memory outputs, 50 % on mem_rdata (the macro's access time);
# -min for hold, as above.
set_input_delay -max [expr {$clk_period * $io_pct}] -clock clk $client_inputs
set_input_delay -min $input_delay_min -clock clk $client_inputs
set_input_delay -max [expr {$clk_period * $macro_pct}] -clock clk $mem_inputs
set_input_delay -min $input_delay_min -clock clk $mem_inputs
set_output_delay -max [expr {$clk_period * $io_pct}] -clock clk $client_outputs
set_output_delay -min [expr {-$flop_hold}] -clock clk $client_outputs
set_output_delay -max [expr {$clk_period * $io_pct}] -clock clk $mem_outputs
set_output_delay -min [expr {-$macro_hold}] -clock clk $mem_outputs

set_driving_cell -lib_cell $input_driver -pin $input_driver_pin [all_inputs -no_clocks]
set_load $output_load [all_outputs]
