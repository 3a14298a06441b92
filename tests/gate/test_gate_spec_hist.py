"""Runs the gate-level cocotb tests of spec_hist on its netlist at the default parameters (a
release check, not part of `make test`)."""

import json

from gate.gate_runner import run_netlist

TOPLEVEL = "spec_hist"
GATE_TESTS = 2
# The flow synthesizes the block at its default parameters; the bench runs its model at the same.
NETLIST_PARAMS = {"VALUE_W": 16, "NUM_BINS": 1024, "BIN_COUNT_W": 24, "TMR_CTRL": 1}


def test_gate_level_spec_hist():
    run_netlist(TOPLEVEL, "gate.tb_gate_spec_hist", GATE_TESTS,
                {"NS_SH_PARAMS": json.dumps(NETLIST_PARAMS)})
