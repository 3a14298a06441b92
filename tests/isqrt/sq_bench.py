"""Bench for isqrt: a source that holds a raised offer until in_ready, sinks with back-pressure,
the specification's cycle-accurate model checked in every cycle, and a port-level scoreboard that
checks order, tags, values (math.isqrt) and the latency of every result.

Inputs are driven just after each rising edge; outputs are sampled at the falling edge.
"""

import json
import os
import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from isqrt.sq_model import Item, Params, SlotModel, expected

CLOCK_PERIOD_NS = 20
PARAMS_ENV = "SQ_PARAMS"


def params_from_env():
    """Parameters of the build under test, passed by the pytest runner."""
    values = json.loads(os.environ.get(PARAMS_ENV, "{}"))
    return Params(radicand_w=values.get("RADICAND_W", 32), frac_bits=values.get("FRAC_BITS", 0),
                  bits_per_cycle=values.get("BITS_PER_CYCLE", 2), tag_w=values.get("TAG_W", 8))


class HoldingSource:
    """Offers items with random gaps (offer_share per cycle when idle); a raised offer stays
    unchanged until the cycle in which in_ready is high."""

    def __init__(self, items, rng, offer_share=1.0):
        self.items = deque(items)
        self.rng = rng
        self.offer_share = offer_share
        self.pending = None

    def offer(self):
        if self.pending is None and self.items and self.rng.random() < self.offer_share:
            self.pending = self.items.popleft()
        return self.pending

    def taken(self):
        self.pending = None

    def drop(self):
        """A reset that also resets the source: its raised offer is gone."""
        self.pending = None

    @property
    def done(self):
        return self.pending is None and not self.items


class Sink:
    """out_ready: always, never, random with a share, or bursts of random lengths."""

    def __init__(self, rng, kind="always", share=0.5, max_burst=12):
        self.rng = rng
        self.kind = kind
        self.share = share
        self.max_burst = max_burst
        self.level = True
        self.left = 0

    def ready(self):
        if self.kind == "always":
            return True
        if self.kind == "never":
            return False
        if self.kind == "random":
            return self.rng.random() < self.share
        if self.left == 0:
            self.level = self.rng.random() < self.share
            self.left = self.rng.randint(1, self.max_burst)
        self.left -= 1
        return self.level


@dataclass
class Sample:
    """What one cycle drove and what the block showed at its falling edge."""
    cycle: int
    rst_n: bool
    in_valid: bool
    item: Item | None
    out_ready: bool
    in_ready: bool
    out_valid: bool
    result: tuple
    presented: Item | None = None


class Scoreboard:
    """Port-level: accepted radicands in order; a result is new in a cycle with out_valid high
    after a cycle that had none or handed one over. Each new result must be the oldest accepted
    radicand's, and appear in the cycle the Latency section gives: with e the cycle in which it
    leaves the last stage (the NUM_STAGES-th cycle after its acceptance with in_ready high), in
    cycle e + 1, or in the cycle after the result ahead of it is taken, whichever is later."""

    def __init__(self, params):
        self.params = params
        # Per accepted radicand: [item, accept cycle, in_ready cycles since, cycle e or None].
        self.accepted = deque()
        self.previous_taken = None
        self.discarded = 0
        self.delivered = 0
        self.latencies = []
        self.previous = None

    def reset(self):
        self.discarded += len(self.accepted)
        self.accepted.clear()
        self.previous = None
        self.previous_taken = None

    def due(self, entry):
        """The cycle in which the entry's result must be new, or None while e is not reached."""
        _, _, _, leave_cycle = entry
        if leave_cycle is None:
            return None
        if self.previous_taken is None:
            return leave_cycle + 1
        return max(leave_cycle + 1, self.previous_taken + 1)

    def sample(self, sample):
        """Returns the item whose result is new in this cycle, or None."""
        if not sample.rst_n:
            self.reset()
            return None
        presented = None
        previous = self.previous
        is_new = sample.out_valid and (previous is None or not previous.out_valid
                                       or previous.out_ready)
        if is_new:
            assert self.accepted, (f"cycle {sample.cycle}: result {sample.result} with no radicand "
                                   "accepted since reset and not yet delivered")
            entry = self.accepted.popleft()
            presented, accept_cycle, _, leave_cycle = entry
            root, rem = expected(presented.radicand, self.params)
            want = (root, rem, presented.tag)
            assert sample.result == want, (
                f"cycle {sample.cycle}: result (root, rem, tag) {sample.result} for radicand "
                f"{presented.radicand:#x} (item {presented.seq}), expected {want}")
            due = self.due(entry)
            assert due == sample.cycle, (
                f"cycle {sample.cycle}: item {presented.seq} accepted in cycle {accept_cycle} "
                f"left the last stage in cycle {leave_cycle}, the result ahead was taken in "
                f"cycle {self.previous_taken}: due in cycle {due}")
            self.latencies.append(sample.cycle - accept_cycle)
            self.delivered += 1
        if sample.out_valid and sample.out_ready:
            self.previous_taken = sample.cycle
        if sample.in_ready:
            for entry in self.accepted:
                if entry[3] is None:
                    entry[2] += 1
                    if entry[2] == self.params.num_stages:
                        entry[3] = sample.cycle
        if sample.in_valid and sample.in_ready:
            self.accepted.append([sample.item, sample.cycle, 0, None])
        self.previous = sample
        return presented

    def summary(self):
        if not self.latencies:
            return "no results"
        return (f"{len(self.latencies)} results; accept to result {min(self.latencies)}.."
                f"{max(self.latencies)} cycles (LATENCY {self.params.latency}); "
                f"{self.discarded} discarded by reset")


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.params = params_from_env()
        self.rng = random.Random(seed)
        self.model = SlotModel(self.params)
        self.board = Scoreboard(self.params)
        self.cycle = 0
        self.seq = 0
        self.previous = None
        # Cleared only by benches that break the upstream rule on purpose.
        self.hold_rule = True
        self.check_widths()

    def check_widths(self):
        dut, params = self.dut, self.params
        widths = {"in_radicand": params.radicand_w, "in_tag": params.tag_w,
                  "out_root": params.root_w, "out_rem": params.rem_w, "out_tag": params.tag_w}
        for name, width in widths.items():
            got = len(getattr(dut, name))
            assert got == width, f"{name} is {got} bits, expected {width} for {params}"

    def items(self, radicands):
        made = []
        for radicand in radicands:
            made.append(Item(radicand=radicand, tag=self.rng.getrandbits(self.params.tag_w),
                             seq=self.seq))
            self.seq += 1
        return made

    async def start(self):
        """Flops from random values. The reset controller asserts rst_n before the first clock
        edge (a falling edge of rst_n, so that the asynchronous reset acts at once whatever
        value the simulator gave it at time zero), then the clock, reset cycles and the cycle
        releasing reset; the next step is cycle 0. Later tests in the same simulation start
        from the state the previous one left."""
        dut = self.dut
        dut.rst_n.value = 1
        dut.in_valid.value = 0
        dut.in_radicand.value = 0
        dut.in_tag.value = 0
        dut.out_ready.value = 0
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start())
        await self.reset(3)
        # The cycle that releases reset: the accept enable is still low, so in_ready is too.
        sample = await self.step(True, None, self.rng.random() < 0.5)
        assert not sample.in_ready

    async def reset(self, cycles):
        """Reset cycles with random offers, which must not be taken."""
        for _ in range(cycles):
            noise = self.items([self.rng.getrandbits(self.params.radicand_w)])[0]
            await self.step(False, noise if self.rng.random() < 0.5 else None,
                            self.rng.random() < 0.5)

    async def step(self, rst_n, item, out_ready):
        """One cycle: drive, let the model and the block show their outputs, compare, then the
        model's clock edge. Returns the Sample."""
        dut, params = self.dut, self.params
        await RisingEdge(dut.clk)
        previous = self.previous
        if (self.hold_rule and rst_n and previous is not None and previous.rst_n
                and previous.in_valid and not previous.in_ready):
            assert item == previous.item, (f"bench cycle {self.cycle}: the driver changed an offer "
                                           f"before in_ready ({previous.item} to {item})")
        dut.rst_n.value = int(rst_n)
        dut.in_valid.value = int(item is not None)
        if item is not None:
            dut.in_radicand.value = item.radicand
            dut.in_tag.value = item.tag
        else:
            # Without in_valid the data lines carry junk, which must not matter.
            dut.in_radicand.value = self.rng.getrandbits(params.radicand_w)
            dut.in_tag.value = self.rng.getrandbits(params.tag_w)
        dut.out_ready.value = int(out_ready)
        self.model.begin(rst_n)
        await FallingEdge(dut.clk)
        sample = Sample(cycle=self.cycle, rst_n=rst_n, in_valid=item is not None, item=item,
                        out_ready=bool(out_ready), in_ready=bool(int(dut.in_ready.value)),
                        out_valid=bool(int(dut.out_valid.value)),
                        result=(dut.out_root.value.to_unsigned(), dut.out_rem.value.to_unsigned(),
                                dut.out_tag.value.to_unsigned()))
        self.compare(sample)
        sample.presented = self.board.sample(sample)
        self.model.end(rst_n, item, out_ready)
        self.previous = sample
        self.cycle += 1
        return sample

    def compare(self, sample):
        model = self.model
        where = f"bench cycle {sample.cycle} (rst_n {int(sample.rst_n)})"
        want_in_ready = model.in_ready()
        assert sample.in_ready == want_in_ready, \
            f"{where}: in_ready {int(sample.in_ready)}, model {int(want_in_ready)}"
        want_valid, want_result = model.outputs()
        assert sample.out_valid == want_valid, \
            f"{where}: out_valid {int(sample.out_valid)}, model {int(want_valid)}"
        if want_result is not None:
            what = "result" if want_valid else "held last result"
            assert sample.result == want_result, \
                f"{where}: {what} (root, rem, tag) {sample.result}, model {want_result}"

    async def run(self, source, sink, cycles=None, resets=None):
        """Cycles of traffic (until the source is done and every result is out when cycles is
        None). resets: None, or a callable that returns a reset length (0: none) per cycle.
        Returns the list of Samples."""
        samples = []
        limit = cycles if cycles is not None else None
        guard = 50 * (len(source.items) + 2) * self.params.latency + 1000
        count = 0
        while True:
            if limit is not None and count >= limit:
                break
            if limit is None and source.done and self.idle():
                break
            assert count < guard, f"no progress after {count} cycles: {self.board.summary()}"
            length = resets(self) if resets is not None else 0
            if length:
                if self.rng.random() < 0.5:
                    source.drop()
                for _ in range(length):
                    noise = self.items([self.rng.getrandbits(self.params.radicand_w)])[0]
                    samples.append(await self.step(
                        False, noise if self.rng.random() < 0.5 else None,
                        self.rng.random() < 0.5))
                count += length
                continue
            sample = await self.step(True, source.offer(), sink.ready())
            if sample.in_valid and sample.in_ready:
                source.taken()
            samples.append(sample)
            count += 1
        return samples

    def idle(self):
        return not self.board.accepted and not (self.previous and self.previous.out_valid
                                                and not self.previous.out_ready)

    async def drain(self):
        await self.run(HoldingSource([], self.rng), Sink(self.rng))
        await self.step(True, None, True)
        assert not self.board.accepted, f"undelivered: {list(self.board.accepted)[:4]}"

    def log(self, name, extra=""):
        self.dut._log.info("%s: %s%s", name, self.board.summary(), extra)


def full_rate_throughput(samples, latency):
    """Results handed over per cycle in a stretch where a radicand was offered in every cycle and
    out_ready stayed high, counted from LATENCY cycles after its start; None if too short."""
    window = samples[latency:]
    if not window:
        return None
    handed = sum(1 for sample in window if sample.out_valid and sample.out_ready)
    return handed / len(window)
