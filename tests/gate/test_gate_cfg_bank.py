"""Runs the gate-level cocotb tests of cfg_bank on its netlist at the default parameters (a
release check, not part of `make test`)."""

import json

from gate.gate_runner import run_netlist

TOPLEVEL = "cfg_bank"
GATE_TESTS = 2
# The flow synthesizes the block at its default parameters (KEY and the register tables too);
# the bench runs its model at the same.
NETLIST_PARAMS = {"NUM_REGS": 16, "NUM_STATUS": 4, "ADDR_W": 12, "COUNT_W": 16, "TMR_CTRL": 1}


def test_gate_level_cfg_bank():
    run_netlist(TOPLEVEL, "gate.tb_gate_cfg_bank", GATE_TESTS,
                {"NS_CB_PARAMS": json.dumps(NETLIST_PARAMS)})
