"""Runs the gate-level cocotb tests of hk_uart on its netlist at the default parameters (a release
check, not part of `make test`)."""

import json

from gate.gate_runner import run_netlist

TOPLEVEL = "hk_uart"
GATE_TESTS = 2
# The flow synthesizes the block at its default parameters; the bench runs its model at the same.
NETLIST_PARAMS = {"NUM_HK": 8, "NUM_PULSE": 8, "CNT_W": 16, "PERIOD_W": 32, "PARITY": 0,
                  "STOP_BITS": 1, "TMR_CTRL": 1}


def test_gate_level_hk_uart():
    run_netlist(TOPLEVEL, "gate.tb_gate_hk_uart", GATE_TESTS,
                {"NS_HK_PARAMS": json.dumps(NETLIST_PARAMS)})
