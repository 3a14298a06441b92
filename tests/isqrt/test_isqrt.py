"""isqrt builds at RADICAND_W 16, 32 and 64, FRAC_BITS 0 and 4, BITS_PER_CYCLE 1, 2 and 4:
every radicand at 16, corner and random values at 32 and 64, random handshakes and reset in
mid-stream at all; and upstream protocol violations at the defaults."""

import json

import pytest

import sim
from isqrt.sq_model import Params

RTL = {"rtl_list": "isqrt/isqrt.f", "chk_list": "isqrt/chk/chk.f"}
# Tag widths: wide enough at 16 to number a whole exhaustive run, the narrowest and widest legal
# ones in one build each.
TAG_W = {16: 16, 32: 8, 64: 12}
TAG_W_OVERRIDE = {(32, 0, 1): 1, (64, 4, 2): 64}
NARROW_TESTS = ["all_radicands", "throughput_after_back_pressure", "random_handshake",
                "reset_mid_stream"]
WIDE_TESTS = ["corner_values_full_rate", "random_values_full_rate",
              "throughput_after_back_pressure", "random_handshake", "reset_mid_stream"]
# Every radicand at 16 in all six combinations; at 32 and 64, three builds each that between
# them hold every BITS_PER_CYCLE and both FRAC_BITS, the defaults among them.
CONFIGS = ([(16, frac, bpc) for frac in (0, 4) for bpc in (1, 2, 4)]
           + [(32, 0, 1), (32, 0, 2), (32, 4, 4), (64, 0, 4), (64, 4, 1), (64, 4, 2)])
PROTOCOL_MODULE = "isqrt.tb_isqrt_protocol"
PROTOCOL_LOG = "{name}: driven in cycle"
PROTOCOL_CASES = {
    "withdrawn_offer": "withdrawn offer",
    "changed_radicand": "changed radicand",
    "changed_tag": "changed tag",
}
# The io checker's assertion on the upstream obligation (Assertions section of the
# specification): a raised in_valid holds with stable radicand and tag until in_ready.
HOLD_ASSERTION = "sq_io_chk: in_valid dropped or its radicand or tag changed before in_ready"


def params_of(width, frac, bpc):
    return Params(radicand_w=width, frac_bits=frac, bits_per_cycle=bpc,
                  tag_w=TAG_W_OVERRIDE.get((width, frac, bpc), TAG_W[width]))


def env(params):
    return {"SQ_PARAMS": json.dumps(params.verilog())}


@pytest.mark.parametrize("width, frac, bpc", CONFIGS,
                         ids=[f"w{width}_frac{frac}_bpc{bpc}" for width, frac, bpc in CONFIGS])
def test_isqrt(width, frac, bpc):
    params = params_of(width, frac, bpc)
    testcase = list(NARROW_TESTS if width == 16 else WIDE_TESTS)
    if params.latency == 3:
        testcase.append("back_pressure_diagram")
    sim.run("isqrt", "isqrt.tb_isqrt", parameters=params.verilog(),
            tag=f"sq_w{width}_f{frac}_b{bpc}", seed=100 + CONFIGS.index((width, frac, bpc)),
            extra_env=env(params), testcase=testcase, **RTL)


def test_isqrt_protocol_violations():
    """Each violation in its own simulation: the checker's assertion must abort it, after the
    bench's line that the violating cycle was driven with in_ready low."""
    params = params_of(32, 0, 2)
    cases = {name: [HOLD_ASSERTION, PROTOCOL_LOG.format(name=text)]
             for name, text in PROTOCOL_CASES.items()}
    sim.run_expect_failures("isqrt", PROTOCOL_MODULE, cases, parameters=params.verilog(),
                            tag="sq_protocol", seed=201, extra_env=env(params), **RTL)


def test_isqrt_protocol_violations_ignored():
    """The same violations without the checkers: the block takes only what is offered with
    in_ready high, and runs on as the model says."""
    params = params_of(32, 0, 2)
    sim.run("isqrt", PROTOCOL_MODULE, parameters=params.verilog(), tag="sq_protocol_free",
            seed=202, checkers=False, extra_env=env(params), testcase=list(PROTOCOL_CASES),
            **RTL)
