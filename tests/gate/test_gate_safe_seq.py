"""Runs the gate-level cocotb tests of safe_seq on its netlist at the default parameters (a
release check, not part of `make test`)."""

import json

from gate.gate_runner import run_netlist
from safe_seq.wd_model import Params

TOPLEVEL = "safe_seq"
GATE_TESTS = 2
# The flow synthesizes the block at its default parameters; the bench runs its model at the same.
NETLIST_PARAMS = Params().hdl()


def test_gate_level_safe_seq():
    run_netlist(TOPLEVEL, "gate.tb_gate_safe_seq", GATE_TESTS,
                {"NS_WD_PARAMS": json.dumps(NETLIST_PARAMS)})
