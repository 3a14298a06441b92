"""Builds the RTL with Verilator through the cocotb runner and runs one cocotb module.

Every build binds the checkers, has assertions on and starts from random flop values.
"""

import hashlib
import os
from pathlib import Path

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

REPO = Path(__file__).resolve().parents[1]
SLANG_STEPS = "4000000"


def file_list(name):
    """Paths named by an rtl/ file list, one per line, relative to the repository."""
    lines = (REPO / "rtl" / name).read_text().splitlines()
    return [REPO / line.strip() for line in lines if line.strip() and not line.startswith("#")]


def build_root():
    return Path(os.environ.get("NS_BUILD_DIR", REPO / "build")) / "sim"


def run(toplevel, test_module, parameters=None, tag="", seed=1, extra_sources=(),
        testcase=None, checkers=True, extra_env=None):
    """Build toplevel with parameters and run the cocotb module; fail unless every test passed."""
    parameters = dict(parameters or {})
    key = f"{toplevel}-{sorted(parameters.items())}-{tag}-{checkers}"
    build_dir = build_root() / f"{toplevel}_{tag}_{hashlib.sha1(key.encode()).hexdigest()[:8]}"
    sources = file_list("rtl.f") + (file_list("chk.f") if checkers else [])
    sources += [Path(src) for src in extra_sources]
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel=toplevel,
        parameters=parameters,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique",
                    "-Wno-fatal", "-CFLAGS", "-O1"],
        build_dir=build_dir,
        always=True,
    )
    env = {"PYTHONPATH": os.pathsep.join([str(REPO / "tests"), os.environ.get("PYTHONPATH", "")])}
    env.update(extra_env or {})
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        build_dir=build_dir,
        test_dir=build_dir,
        testcase=testcase,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env=env,
    )
    num_tests, num_failed = get_results(results)
    assert num_tests > 0, f"{test_module}: no cocotb test ran"
    assert num_failed == 0, f"{test_module}: {num_failed} of {num_tests} cocotb tests failed"
