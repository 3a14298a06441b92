"""Gate-level tests of evt_builder's netlist in Icarus with the sky130hd cell models.

From unknown values through reset: every control output known, and wr_req low. Then one
top-level test against the reference model, every output compared in every cycle: hits on
several channels, some in one cycle, a loss burst, bad grants, a reset in operation."""

import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from bench_util import Resolved, unknown_outputs
from evt_builder.eb_bench import Bench, params, start_clock
from evt_builder.eb_model import (FINE_W, LATENCY_MIN, TYPE_EPOCH, TYPE_HIT, TYPE_STATUS,
                                  EvtBuilderModel, describe, epoch_word, word_type)

# wr_data comes from the FIFO storage, which has no reset: it may stay unknown until the first
# word is pushed. Every other output is control state.
CONTROL_OUTPUTS = ("wr_req", "wr_addr", "ring_wr_ptr", "ring_level", "lost_count", "fifo_hwm",
                   "tmr_err")
RESET_CYCLES = 4
RUN_CYCLES = 64
EPOCH_CYCLES = 1 << FINE_W

def unknown_controls(dut):
    return unknown_outputs(dut, CONTROL_OUTPUTS)


def check_port_widths(dut, prm):
    """The netlist's flattened ports match the parameters the model runs with."""
    widths = {"hit_strobe": prm["NUM_CH"], "hit_height": prm["NUM_CH"] * prm["PH_W"],
              "wr_addr": prm["ADDR_W"], "rd_ptr": prm["ADDR_W"], "ring_wr_ptr": prm["ADDR_W"],
              "ring_level": prm["ADDR_W"], "wr_data": 32, "lost_count": 32,
              "fifo_hwm": prm["FIFO_DEPTH"].bit_length()}
    wrong = {name: (len(getattr(dut, name)), width) for name, width in widths.items()
             if len(getattr(dut, name)) != width}
    assert not wrong, f"netlist port widths (netlist, expected): {wrong}"


@cocotb.test()
async def gate_reset_from_x(dut):
    """Every flop starts unknown. rst_n is held low from time zero with every other input driven
    (random strobes, heights, grants and readout pointer): the asynchronous reset makes every
    control output known before the first clock edge, with the values the model gives for reset,
    and they stay so through reset. Released with the inputs idle, every control output stays
    known and equal to the model's in every cycle after, with wr_req low."""
    prm = params()
    check_port_widths(dut, prm)
    assert unknown_controls(dut), "outputs were already known before reset: nothing started from X"
    rng = random.Random(3)
    model = EvtBuilderModel(prm["NUM_CH"], prm["PH_W"], prm["FIFO_DEPTH"], prm["BUF_DEPTH"],
                            prm["ADDR_W"], prm["TS_RESET"])
    hit_bits = prm["NUM_CH"] * prm["PH_W"]

    def drive(rst_n, strobes, heights, gnt, rd_ptr):
        dut.rst_n.value = rst_n
        dut.hit_strobe.value = strobes
        dut.hit_height.value = heights
        dut.wr_gnt.value = gnt
        dut.rd_ptr.value = rd_ptr

    def check(label, expected):
        unknown = unknown_controls(dut)
        assert not unknown, f"{label}: control outputs unknown: {unknown}"
        got = {name: int(getattr(dut, name).value) for name in CONTROL_OUTPUTS}
        want = {name: expected[name] for name in CONTROL_OUTPUTS}
        assert got == want, f"{label}: outputs {got}, model {want}"
        assert got["wr_req"] == 0, f"{label}: wr_req high"

    drive(0, rng.getrandbits(prm["NUM_CH"]), rng.getrandbits(hit_bits), 1,
          rng.getrandbits(prm["ADDR_W"]))
    await Timer(5, "ns")
    check("rst_n low, before the first clock edge", model.cycle(0))
    await start_clock(dut)
    for cycle in range(RESET_CYCLES):
        await RisingEdge(dut.clk)
        drive(0, rng.getrandbits(prm["NUM_CH"]), rng.getrandbits(hit_bits), rng.getrandbits(1),
              rng.getrandbits(prm["ADDR_W"]))
        await FallingEdge(dut.clk)
        check(f"reset cycle {cycle}", model.cycle(0))
    # Synchronous release; the readout restarts at 0 with the write pointer.
    for cycle in range(-1, RUN_CYCLES):
        await RisingEdge(dut.clk)
        drive(1, 0, rng.getrandbits(hit_bits), 0, 0)
        await FallingEdge(dut.clk)
        check(f"cycle {cycle} after release", model.cycle(1, 0, None, 0, 0))
    dut._log.info("gate reset from X: %d control outputs known before the first edge, through "
                  "%d reset cycles and %d cycles after release, wr_req low", len(CONTROL_OUTPUTS),
                  RESET_CYCLES, RUN_CYCLES + 1)


class GateBench(Bench):
    """The block's bench on the netlist: outputs read through Resolved, and every write the
    model makes recorded beside the design's, since the last reset."""

    def __init__(self, dut, seed, grant_phase=0):
        super().__init__(dut, seed, grant_phase)
        self.out_handles = {name: Resolved(handle) for name, handle in self.out_handles.items()}

    def start_over(self):
        super().start_over()
        self.model_writes = []

    def score(self, spec, strobes, got, gnt):
        self.model_writes += [(spec, event[1], event[2]) for event in self.model.events
                              if event[0] == "write"]
        super().score(spec, strobes, got, gnt)

    def check_writes(self, label):
        """Every granted address and word of the design, in order and in the cycle, as the
        model wrote them."""
        assert self.written, f"{label}: nothing written"
        for (spec, addr, word), expected in zip(self.written, self.model_writes):
            assert (spec, addr, word) == expected, \
                (f"{label}: write in cycle {spec} to {addr:#x} of {describe(word)}, model "
                 f"cycle {expected[0]} to {expected[1]:#x} of {describe(expected[2])}")
        assert len(self.written) == len(self.model_writes), \
            f"{label}: {len(self.written)} words written, model {len(self.model_writes)}"
        self.dut._log.info("%s: %d granted writes equal to the model's", label, len(self.written))


def random_hits(prob):
    """Hit source: each channel strobes with probability prob each cycle."""
    def source(bench, spec):
        return {ch: bench.rng.getrandbits(bench.ph_w) for ch in range(bench.num_ch)
                if bench.rng.random() < prob}
    return source


@cocotb.test()
async def gate_hits_losses_grants_reset(dut):
    """Against the model in every cycle (wr_req, wr_addr, wr_data while requested, ring pointer
    and level, lost_count, fifo_hwm, tmr_err), with grants only in the write slot of a
    FRAME_LEN-cycle frame: isolated hits on several channels, the first after reset behind its
    epoch word and the others offered LATENCY_MIN cycles after their strobes; hits in one cycle
    on four and on all channels; a loss burst with the writer stalled; skipped and spurious
    grants with a slow readout; the first epoch boundary; a reset under traffic. The buffer is
    read back and decoded into the captured hits and the reported losses."""
    bench = GateBench(dut, seed=7, grant_phase=1)
    await bench.start()

    # Isolated hits on several channels.
    channels = (2, 7, 11, 0, 15)
    for index, channel in enumerate(channels):
        bench.hit_at(2 + 30 * index, channel)
    await bench.run(30 * len(channels) + 10)
    assert bench.latencies[1:] == [LATENCY_MIN] * (len(channels) - 1), \
        f"isolated hits: latencies {bench.latencies}"
    assert [word_type(word) for _, _, word in bench.written] == \
        [TYPE_EPOCH] + [TYPE_HIT] * len(channels)

    # Hits in one cycle: four channels, then all of them; none lost.
    start = bench.spec_cycle
    for channel in (1, 4, 9, 14):
        bench.hit_at(start + 2, channel)
    for channel in range(bench.num_ch):
        bench.hit_at(start + 40, channel)
    await bench.run(40 + bench.num_ch * bench.frame_len + 20)
    await bench.drain(flush_hit=False)
    bench.check_stream("hits in one cycle")
    assert bench.lost == 0
    bench.check_writes("isolated hits and hits in one cycle")

    # Loss burst: the writer stalled, the FIFO fills, the capture registers stay full and later
    # strobes are lost; then the status word reports them.
    bench.grants.stalled = True
    bench.hit_source = random_hits(0.5)
    await bench.run(80)
    assert bench.model.count() == bench.fifo_depth, "the FIFO did not fill"
    bench.hit_source = None
    bench.grants.stalled = False
    await bench.drain()
    bench.check_stream("loss burst")
    assert bench.lost > 0, "no hit lost in the loss burst"
    assert TYPE_STATUS in [word_type(word) for _, _, word in bench.written], "no status word"
    assert int(dut.lost_count.value) == bench.lost

    # Skipped write slots, wr_gnt also without wr_req, a readout that reads every third cycle.
    bench.grants.skip_prob = 0.25
    bench.grants.spurious = True
    bench.readout.period = 3
    bench.hit_source = random_hits(0.02)
    await bench.run(500)
    await bench.drain()
    bench.check_stream("skipped and spurious grants")
    bench.check_writes("before the reset in operation")

    # Across the first epoch boundary, 2**14 cycles after reset: an epoch word for epoch 1
    # before the first hit in it.
    bench.grants.skip_prob = 0.0
    bench.readout.period = 1
    bench.hit_source = random_hits(0.001)
    await bench.run_until(lambda: bench.spec_cycle > EPOCH_CYCLES + 200, 2 * EPOCH_CYCLES)
    await bench.drain()
    bench.check_stream("across an epoch boundary")
    assert epoch_word(1) in [word for _, _, word in bench.written], "no word for epoch 1"
    bench.check_writes("before the reset in operation")

    # Reset under traffic; then traffic from the reset state. Latency is measured here, where
    # the specification's bound holds: no write slot skipped, the ring never without space.
    bench.hit_source = random_hits(0.2)
    await bench.run(100)
    await bench.reset(2)
    bench.latencies = []
    bench.hit_source = random_hits(0.03)
    await bench.run(300)
    await bench.drain()
    bench.check_stream("after a reset in operation")
    bench.check_writes("after a reset in operation")
    bench.check_latency("after a reset in operation")
