"""Builds a routed netlist with the sky130hd cell models in Icarus and runs its gate-level cocotb
bench; shared by the companion blocks' gate-level runners. A missing netlist or cell model, or a
netlist that does not hold the block's module, fails."""

import os
import re
from pathlib import Path

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

import sim

CELL_MODELS = ("primitives.v", "sky130_fd_sc_hd.v")


def run_netlist(toplevel, test_module, num_expected, extra_env):
    """Runs test_module on the netlist that NS_NETLIST names; asserts that num_expected tests
    ran and none failed. extra_env: the bench's environment beyond PYTHONPATH."""
    netlist = Path(os.environ["NS_NETLIST"])
    models = Path(os.environ["PDK_ROOT"]) / "sky130A/libs.ref/sky130_fd_sc_hd/verilog"
    sources = [netlist] + [models / name for name in CELL_MODELS]
    for source in sources:
        assert source.is_file(), f"gate-level source missing: {source}"
    assert re.search(rf"^\s*module\s+{toplevel}\s*\(", netlist.read_text(), re.MULTILINE), \
        f"{netlist} holds no module {toplevel}"
    build_dir = sim.build_root() / f"gate_{toplevel}"
    runner = get_runner("icarus")
    runner.build(sources=sources, hdl_toplevel=toplevel, build_dir=build_dir,
                 defines={"FUNCTIONAL": 1, "UNIT_DELAY": "#1"}, timescale=("1ns", "1ps"),
                 always=True)
    results = runner.test(test_module=test_module, hdl_toplevel=toplevel,
                          build_dir=build_dir, test_dir=build_dir, seed=1,
                          extra_env={"PYTHONPATH": str(sim.REPO / "tests"), **extra_env})
    num_tests, num_failed = get_results(results)
    assert num_tests == num_expected, f"{num_tests} gate-level tests ran, {num_expected} expected"
    assert num_failed == 0, f"{num_failed} of {num_tests} gate-level tests failed"
