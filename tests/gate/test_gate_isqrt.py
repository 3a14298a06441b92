"""Runs the gate-level cocotb tests of isqrt on its netlist at the default parameters (a
release check, not part of `make test`)."""

import json

from gate.gate_runner import run_netlist

TOPLEVEL = "isqrt"
GATE_TESTS = 2
# The flow synthesizes the block at its default parameters; the bench runs its model at the same.
NETLIST_PARAMS = {"RADICAND_W": 32, "FRAC_BITS": 0, "BITS_PER_CYCLE": 2, "TAG_W": 8}


def test_gate_level_isqrt():
    run_netlist(TOPLEVEL, "gate.tb_gate_isqrt", GATE_TESTS,
                {"SQ_PARAMS": json.dumps(NETLIST_PARAMS)})
