"""The test plan's directed corners of isqrt (stalls at every stage, corner values under
back-pressure, reset with radicands in flight) at every parameter set that test_isqrt builds,
each in a build of its own."""

import pytest

import sim
from isqrt.test_isqrt import CONFIGS, RTL, env, params_of

CORNER_TESTS = ["stall_every_stage", "corner_values_held", "reset_in_flight"]


@pytest.mark.parametrize("width, frac, bpc", CONFIGS,
                         ids=[f"w{width}_frac{frac}_bpc{bpc}" for width, frac, bpc in CONFIGS])
def test_isqrt_corners(width, frac, bpc):
    params = params_of(width, frac, bpc)
    sim.run("isqrt", "isqrt.tb_isqrt_corners", parameters=params.verilog(),
            tag=f"sq_corners_w{width}_f{frac}_b{bpc}", seed=300 + CONFIGS.index((width, frac, bpc)),
            extra_env=env(params), testcase=CORNER_TESTS, **RTL)
