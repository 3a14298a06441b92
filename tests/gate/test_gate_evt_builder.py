"""Runs the gate-level cocotb tests of evt_builder on its netlist at the default parameters (a
release check, not part of `make test`)."""

import json

from gate.gate_runner import run_netlist

TOPLEVEL = "evt_builder"
GATE_TESTS = 2
# The flow synthesizes the block at its default parameters; the bench runs its model at the same.
NETLIST_PARAMS = {"NUM_CH": 16, "PH_W": 12, "FIFO_DEPTH": 32, "BUF_DEPTH": 4096, "ADDR_W": 12,
                  "TMR_CTRL": 1, "TS_RESET": 0, "FRAME_LEN": 4}


def test_gate_level_evt_builder():
    run_netlist(TOPLEVEL, "gate.tb_gate_evt_builder", GATE_TESTS,
                {"NS_EB_PARAMS": json.dumps(NETLIST_PARAMS)})
