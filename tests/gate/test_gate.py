"""Runs nibble_scrub's gate-level cocotb tests on the routed netlist that `make pnr` left in the
build folder (a release check, not part of `make test`). A missing netlist or cell model fails."""

from gate.gate_runner import run_netlist

TOPLEVEL = "nibble_scrub"
GATE_TESTS = 2


def test_gate_level():
    run_netlist(TOPLEVEL, "gate.tb_gate", GATE_TESTS, {})
