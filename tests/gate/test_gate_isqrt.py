"""Runs the gate-level cocotb tests of isqrt on its netlist at the default parameters (a release
check, not part of `make test`). A missing netlist or cell model, or a netlist that does not hold
the isqrt module, fails."""

import json
import os
import re
from pathlib import Path

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

import sim

CELL_MODELS = ("primitives.v", "sky130_fd_sc_hd.v")
TOPLEVEL = "isqrt"
GATE_TESTS = 2
# The flow synthesizes the block at its default parameters; the bench runs its model at the same.
NETLIST_PARAMS = {"RADICAND_W": 32, "FRAC_BITS": 0, "BITS_PER_CYCLE": 2, "TAG_W": 8}


def test_gate_level_isqrt():
    netlist = Path(os.environ["NS_NETLIST"])
    models = Path(os.environ["PDK_ROOT"]) / "sky130A/libs.ref/sky130_fd_sc_hd/verilog"
    sources = [netlist] + [models / name for name in CELL_MODELS]
    for source in sources:
        assert source.is_file(), f"gate-level source missing: {source}"
    assert re.search(rf"^\s*module\s+{TOPLEVEL}\s*\(", netlist.read_text(), re.MULTILINE), \
        f"{netlist} holds no module {TOPLEVEL}"
    build_dir = sim.build_root() / f"gate_{TOPLEVEL}"
    runner = get_runner("icarus")
    runner.build(sources=sources, hdl_toplevel=TOPLEVEL, build_dir=build_dir,
                 defines={"FUNCTIONAL": 1, "UNIT_DELAY": "#1"}, timescale=("1ns", "1ps"),
                 always=True)
    results = runner.test(test_module="gate.tb_gate_isqrt", hdl_toplevel=TOPLEVEL,
                          build_dir=build_dir, test_dir=build_dir, seed=1,
                          extra_env={"PYTHONPATH": str(sim.REPO / "tests"),
                                     "SQ_PARAMS": json.dumps(NETLIST_PARAMS)})
    num_tests, num_failed = get_results(results)
    assert num_tests == GATE_TESTS, f"{num_tests} gate-level tests ran, {GATE_TESTS} expected"
    assert num_failed == 0, f"{num_failed} of {num_tests} gate-level tests failed"
