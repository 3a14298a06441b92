# OpenROAD flow settings for spec_hist on sky130hd, one clock at 50 MHz,
# timed at the slow and fast corners. The two bin RAMs are outside the block:
# their pins are the block's ports.
NS_REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = spec_hist
export DESIGN_NICKNAME = spec_hist
export PLATFORM = sky130hd

export VERILOG_FILES = $(addprefix $(NS_REPO)/,$(shell grep -v '^\#' $(NS_REPO)/rtl/spec_hist/spec_hist.f))
export SDC_FILE = $(NS_REPO)/flow/spec_hist/constraint.sdc
# Writes the per-corner slack and routing figures that flow/pnr_check.py reads.
export POST_FINAL_REPORT_TCL = $(NS_REPO)/flow/signoff.tcl
# The bin RAMs' read data arrives late in the cycle (the macros' falling-edge
# read timing): its paths are reported beside the worst one.
export NS_WATCHED_INPUTS = mem0_rd_data* mem1_rd_data*

# slang reads the SystemVerilog as written.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = --max-constexpr-steps 4000000
# Without -noabc, adders on sky130hd become slow ripple chains.
export SYNTH_ARGS = -noabc

export CORNERS = slow fast
export SLOW_LIB_FILES = $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib/sky130_fd_sc_hd__ss_100C_1v60.lib
export FAST_LIB_FILES = $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib/sky130_fd_sc_hd__ff_n40C_1v95.lib

export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.55
export TNS_END_PERCENT = 100
# Hold is repaired after clock-tree synthesis and after global routing, on
# estimated parasitics; detailed routing and extraction then move the short
# paths by some tens of picoseconds either way. Repairing to 0.1 ns keeps the
# routed figure at or above zero at both corners.
export HOLD_SLACK_MARGIN = 0.1
