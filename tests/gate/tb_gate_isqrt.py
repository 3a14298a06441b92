"""Gate-level tests of isqrt's netlist in Icarus with the sky130hd cell models.

From unknown values through reset: in_ready and out_valid known and low, then as the slot model
says after the release. Then one top-level test against math.isqrt through the block's slot
model and scoreboard, every cycle compared: corner values at full rate, random values with input
gaps, back-pressure and a stall that fills the pipeline, and resets in operation."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from bench_util import UNKNOWN, unknown_outputs
from isqrt.sq_bench import (CLOCK_PERIOD_NS, Bench, HoldingSource, Sink, full_rate_throughput,
                            params_from_env)
from isqrt.sq_model import SlotModel, corner_values, random_values

CONTROL_OUTPUTS = ("in_ready", "out_valid")
# The result registers have no reset (the specification's Reset section): they are undefined
# until the first result after reset, so they may stay unknown through it.
DATA_OUTPUTS = ("out_root", "out_rem", "out_tag")
RESET_CYCLES = 4
NUM_RANDOM = 1500


def unknown_controls(dut):
    return unknown_outputs(dut, CONTROL_OUTPUTS)


class KnownControl:
    """A control output: reading it while any bit is X or Z fails the test."""

    def __init__(self, name, handle):
        self.name = name
        self.handle = handle

    @property
    def value(self):
        value = self.handle.value
        assert value.is_resolvable, f"control output {self.name} unknown: {value}"
        return value


class ResolvedData:
    """A data output whose to_unsigned() is UNKNOWN if any bit is X or Z."""

    def __init__(self, handle):
        self.handle = handle

    @property
    def value(self):
        return self

    def to_unsigned(self):
        value = self.handle.value
        return value.to_unsigned() if value.is_resolvable else UNKNOWN


class GateDut:
    """The netlist's handles as the bench sees them: outputs read through the classes above,
    everything else passed through."""

    def __init__(self, dut):
        self._dut = dut
        self._outputs = {name: KnownControl(name, getattr(dut, name)) for name in CONTROL_OUTPUTS}
        self._outputs.update({name: ResolvedData(getattr(dut, name)) for name in DATA_OUTPUTS})

    def __getattr__(self, name):
        outputs = self.__dict__["_outputs"]
        return outputs[name] if name in outputs else getattr(self.__dict__["_dut"], name)


class GateBench(Bench):
    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.dut = GateDut(dut)


@cocotb.test()
async def gate_reset_from_x(dut):
    """Every flop starts unknown. rst_n is held low from time zero with every other input driven
    (random offers with in_valid high, random out_ready): the asynchronous reset makes in_ready
    and out_valid known and low before the first clock edge, and they stay so through reset.
    Released with no offers, they are as the slot model says in every cycle after: in_ready low
    in the releasing cycle and high from cycle 0, out_valid low."""
    params = params_from_env()
    Bench(dut, seed=0)  # checks the netlist's port widths against the parameters
    assert unknown_controls(dut), "outputs were already known before reset: nothing started from X"
    rng = random.Random(3)
    model = SlotModel(params)

    def drive(rst_n, in_valid, out_ready):
        dut.rst_n.value = rst_n
        dut.in_valid.value = in_valid
        dut.in_radicand.value = rng.getrandbits(params.radicand_w)
        dut.in_tag.value = rng.getrandbits(params.tag_w)
        dut.out_ready.value = out_ready

    def check(label, out_ready):
        unknown = unknown_controls(dut)
        assert not unknown, f"{label}: control outputs unknown: {unknown}"
        got = {name: int(getattr(dut, name).value) for name in CONTROL_OUTPUTS}
        want = {"in_ready": int(model.in_ready()), "out_valid": int(model.outputs()[0])}
        assert got == want, f"{label}: outputs {got}, model {want}"

    drive(0, 1, 1)
    model.begin(False)
    await Timer(5, "ns")
    check("rst_n low, before the first clock edge", 1)
    assert int(dut.in_ready.value) == 0 and int(dut.out_valid.value) == 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start())
    for cycle in range(RESET_CYCLES):
        await RisingEdge(dut.clk)
        out_ready = rng.getrandbits(1)
        drive(0, rng.getrandbits(1), out_ready)
        model.begin(False)
        await FallingEdge(dut.clk)
        check(f"reset cycle {cycle}", out_ready)
        assert int(dut.in_ready.value) == 0 and int(dut.out_valid.value) == 0
        model.end(False, None, out_ready)
    # Synchronous release (cycle -1), then cycles with no offer and random out_ready.
    run_cycles = 3 * params.latency
    for cycle in range(-1, run_cycles):
        await RisingEdge(dut.clk)
        out_ready = rng.getrandbits(1)
        drive(1, 0, out_ready)
        model.begin(True)
        await FallingEdge(dut.clk)
        check(f"cycle {cycle} after release", out_ready)
        assert int(dut.in_ready.value) == int(cycle >= 0), f"cycle {cycle}: in_ready"
        model.end(True, None, out_ready)
    dut._log.info("gate reset from X: %s known and low before the first edge and through %d "
                  "reset cycles, as the model for %d cycles after release", CONTROL_OUTPUTS,
                  RESET_CYCLES, run_cycles + 1)


async def full_rate(bench, radicands, name):
    """One radicand offered per cycle with out_ready high: every one is taken at once and, after
    LATENCY cycles, one result per cycle comes out."""
    items = bench.items(radicands)
    samples = await bench.run(HoldingSource(items, bench.rng), Sink(bench.rng, "always"),
                              cycles=len(items))
    assert all(sample.in_valid and sample.in_ready for sample in samples), \
        f"{name}: a radicand offered at full rate waited for in_ready"
    await bench.drain()
    throughput = full_rate_throughput(samples, bench.params.latency)
    assert throughput == 1.0, f"{name}: {throughput} results per cycle at full rate, not 1"


@cocotb.test()
async def gate_results_stalls_reset(dut):
    """Against the slot model in every cycle (in_ready, out_valid, the result or the held last
    result) and the scoreboard (order, tags, math.isqrt values, the latency of every result):
    corner values at full rate; random values with input gaps under random, bursty and no
    back-pressure; a stall that fills the pipeline; a reset with the pipeline full and stalled;
    random resets of one to three cycles under traffic; then drained."""
    bench = GateBench(dut, seed=21)
    params = bench.params
    await bench.start()

    corners = corner_values(params)
    await full_rate(bench, corners, "corner values")
    assert bench.board.delivered == len(corners)
    bench.log("corner values at full rate", f"; {len(corners)} corner values")

    source = HoldingSource(bench.items(random_values(params, bench.rng, NUM_RANDOM)), bench.rng)
    for kind, share, offer_share, cycles in (("random", 0.5, 0.8, 150), ("bursts", 0.6, 1.0, 150),
                                             ("never", 0, 1.0, 3 * params.latency),
                                             ("always", 1, 0.5, 100), ("random", 0.2, 1.0, 150)):
        source.offer_share = offer_share
        samples = await bench.run(source, Sink(bench.rng, kind, share), cycles=cycles)
        if kind == "never":
            assert samples[-1].out_valid and not samples[-1].in_ready, \
                "a long stall did not fill the pipeline"
    await bench.run(source, Sink(bench.rng, "random", share=0.5))
    await bench.drain()
    assert bench.board.delivered == len(corners) + NUM_RANDOM, \
        f"{bench.board.delivered} results for {len(corners) + NUM_RANDOM} radicands"
    bench.log("random values with gaps and back-pressure")

    # Reset with the pipeline full and stalled: everything in flight is discarded.
    source = HoldingSource(bench.items(random_values(params, bench.rng, 4 * params.latency)),
                           bench.rng)
    await bench.run(source, Sink(bench.rng, "never"), cycles=3 * params.latency)
    assert bench.previous.out_valid and not bench.previous.in_ready, "the stall did not fill"
    # Every stage and both buffer entries hold a radicand; the scoreboard counts the one at the
    # outputs as presented, so the stages and the skid entry hold the rest.
    in_flight, discarded = len(bench.board.accepted), bench.board.discarded
    assert in_flight == params.num_stages + 1, \
        f"{in_flight} radicands in the stages and skid entry, not NUM_STAGES + 1"
    source.drop()
    await bench.reset(2)
    assert bench.board.discarded == discarded + in_flight
    await bench.run(source, Sink(bench.rng, "random", share=0.7))
    await bench.drain()

    # Random resets under traffic.
    source = HoldingSource(bench.items(random_values(params, bench.rng, NUM_RANDOM)), bench.rng,
                           offer_share=0.8)
    resets_with_work = []

    def resets(active_bench):
        if active_bench.rng.random() >= 1 / (2 * params.latency + 20):
            return 0
        if active_bench.board.accepted:
            resets_with_work.append(len(active_bench.board.accepted))
        return active_bench.rng.randint(1, 3)

    await bench.run(source, Sink(bench.rng, "bursts", share=0.6, max_burst=2 * params.latency),
                    resets=resets)
    await bench.drain()
    assert len(resets_with_work) >= 5, f"only {len(resets_with_work)} resets hit work in flight"
    bench.log("resets in operation", f"; {len(resets_with_work)} random resets with up to "
              f"{max(resets_with_work)} radicands in flight")
