"""Top-level bench for nibble_scrub: clients, behavioural SRAM, reference model and scoreboard.

Inputs are driven just after each rising edge; every output is sampled at the falling edge and
compared with the model's prediction for that cycle.
"""

import json
import os
import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadWrite, RisingEdge
from cocotb.utils import get_sim_time

import bench_util
from bench_util import CycleRunner, check_landed, drive_reset_low, flip_bit, replica_bit
from model import hsiao
from model.sram import Sram
from model.top_model import OUTPUTS, READ_LAT, TopModel

CLOCK_PERIOD_NS = 20
DEFAULT_PARAMS = {"DATA_W": 32, "DEPTH": 4096, "ADDR_W": 12, "FRAME_LEN": 4, "TMR_CTRL": 1,
                  "INIT_DATA": 0, "COUNT_W": 16}
# Compared only while the qualifying output is expected high. mem_addr is compared in every
# cycle: the specification makes it zero whenever mem_en is low, but in the cycle in which rst_n
# falls, where it holds (and the model says so).
QUALIFIED = {
    "mem_wdata": "mem_we",
    "rd_data": "rd_valid",
    "rd_corrected": "rd_valid",
    "rd_uncorrectable": "rd_valid",
    "rd_addr_err": "rd_valid",
}


def params():
    """Parameters of the build under test, passed by the pytest runner."""
    merged = dict(DEFAULT_PARAMS)
    merged.update(json.loads(os.environ.get("NS_TOP_PARAMS", "{}")))
    return merged


async def start_clock(dut):
    """Start clk at CLOCK_PERIOD_NS unless it already runs in this cocotb test."""
    await bench_util.start_clock(dut, CLOCK_PERIOD_NS)


class ClockProbe:
    """Records the time of every clk edge while it runs; check() fails unless every period is
    CLOCK_PERIOD_NS with the clock high for half of it."""

    def __init__(self, dut):
        self.dut = dut
        self.rises = []
        self.falls = []
        self.tasks = [cocotb.start_soon(self._watch(RisingEdge, self.rises)),
                      cocotb.start_soon(self._watch(FallingEdge, self.falls))]

    async def _watch(self, trigger, times):
        while True:
            await trigger(self.dut.clk)
            times.append(get_sim_time("ns"))

    def check(self, label):
        for task in self.tasks:
            task.cancel()
        periods = [later - earlier for earlier, later in zip(self.rises, self.rises[1:])]
        falls_after = [when for when in self.falls if when > self.rises[0]]
        highs = [fall - rise for rise, fall in zip(self.rises, falls_after)]
        assert len(self.rises) > 2 and highs, f"{label}: clk did not run"
        self.dut._log.info("%s: clk %d rising edges from %s to %s ns, period %s..%s ns, "
                           "high %s..%s ns", label, len(self.rises), self.rises[0],
                           self.rises[-1], min(periods), max(periods), min(highs), max(highs))
        assert set(periods) == {CLOCK_PERIOD_NS}, \
            f"{label}: clk periods {sorted(set(periods))} ns, first odd one after " \
            f"{next(self.rises[k] for k, gap in enumerate(periods) if gap != CLOCK_PERIOD_NS)} ns"
        assert set(highs) == {CLOCK_PERIOD_NS / 2}, f"{label}: clk high times {sorted(set(highs))}"


class Client:
    """One request/grant client; a raised request holds with its fields until granted.

    Directed requests come from a queue (each may name the earliest spec cycle to raise it);
    with random traffic on, a new random request follows every grant after a random gap.
    """

    def __init__(self, rng, fields):
        self.rng = rng
        self.fields = fields            # name -> width, driven with the request
        self.queue = deque()
        self.current = None
        self.held = 0
        self.random_on = False
        self.gap_max = 6
        self.addr_fn = None
        self.idle = 0
        self.idle_values = {}           # fields driven while idle instead of random values
        self.grants = []                # (bench cycle, spec cycle, request)

    def push(self, at=None, drop_after=None, **fields):
        request = {name: fields.get(name, 0) for name in self.fields}
        request["at"] = at
        request["drop_after"] = drop_after
        self.queue.append(request)

    def random_traffic(self, addr_fn, gap_max=6):
        self.random_on = True
        self.addr_fn = addr_fn
        self.gap_max = gap_max
        self.idle = self.rng.randint(0, gap_max)

    def stop(self):
        self.random_on = False

    def busy(self):
        return self.current is not None or bool(self.queue)

    def drive(self, spec_cycle):
        """(req, fields) for this cycle."""
        if self.current is None and spec_cycle is not None:
            if self.queue and (self.queue[0]["at"] is None or self.queue[0]["at"] <= spec_cycle):
                self.current = self.queue.popleft()
                self.held = 0
            elif not self.queue and self.random_on:
                if self.idle > 0:
                    self.idle -= 1
                else:
                    self.current = {name: self.rng.getrandbits(width)
                                    for name, width in self.fields.items()}
                    if "addr" in self.fields:
                        self.current["addr"] = self.addr_fn(self.rng)
                    if "inject" in self.fields:
                        self.current["inject"] = 0
                    self.current["at"] = None
                    self.current["drop_after"] = None
                    self.held = 0
        if self.current is None:
            # Idle: fields wander (or take idle_values), the design must ignore them.
            fields = {name: self.rng.getrandbits(width) for name, width in self.fields.items()}
            fields.update(self.idle_values)
            return 0, fields
        return 1, self.current

    def observe(self, gnt, bench_cycle, spec_cycle):
        if self.current is None:
            return
        if gnt:
            self.grants.append((bench_cycle, spec_cycle, self.current))
            self.current = None
            if self.random_on:
                self.idle = self.rng.randint(0, self.gap_max)
            return
        self.held += 1
        if self.current["drop_after"] is not None and self.held >= self.current["drop_after"]:
            self.current = None


class Bench(CycleRunner):
    """Drives the top, runs the model beside it and compares every output every cycle."""

    def __init__(self, dut, seed, sram_init="codewords"):
        self.dut = dut
        self.params = params()
        self.data_w = self.params["DATA_W"]
        self.depth = self.params["DEPTH"]
        self.addr_w = self.params["ADDR_W"]
        self.frame_len = self.params["FRAME_LEN"]
        self.tmr = self.params["TMR_CTRL"]
        self.code_w = hsiao.code_width(self.data_w)
        self.rng = random.Random(seed)
        self.model = TopModel(self.data_w, self.depth, self.addr_w, self.frame_len, self.tmr,
                              init_data=self.params["INIT_DATA"],
                              count_w=self.params["COUNT_W"])
        self.sram = Sram(self.depth, self.code_w, seed * 7919 + 1, init=sram_init,
                         encode_fn=self.model.encode, data_w=self.data_w)
        self.wr = Client(random.Random(seed * 31 + 1),
                         {"addr": self.addr_w, "data": self.data_w, "inject": self.code_w})
        self.rd = Client(random.Random(seed * 31 + 2), {"addr": self.addr_w})
        self.scrub_en = 1
        self.init_req = 0
        self.count_clr = 0
        self.rst_n = 0
        self.rst_prev = 0
        self.spec_cycle = None
        self.bench_cycle = 0
        self.compare_on = False
        self.hooks = {}
        self.mid_cycle = {}
        self.upsets = {}
        self.flop_upsets = {}
        self.gnt_fifo = deque()
        self.latencies = []
        self.log = []                   # (bench cycle, spec cycle, phase, outputs) per cycle
        self.keep_log = True
        self.mem_rdata = self.sram.rdata
        self.out_handles = {name: getattr(dut, name) for name in OUTPUTS}
        self.in_handles = {name: getattr(dut, name) for name in (
            "rst_n", "wr_req", "wr_addr", "wr_data", "wr_inject", "rd_req", "rd_addr",
            "scrub_en", "init_req", "count_clr", "mem_rdata")}

    # ------------------------------------------------------------------ control
    async def start(self):
        """Reset low, clock running (started once per cocotb test); comparisons begin once reset
        has reached every flop."""
        await drive_reset_low(self.in_handles["rst_n"])
        for name in ("wr_req", "rd_req", "wr_addr", "wr_data", "wr_inject", "rd_addr",
                     "init_req", "count_clr", "mem_rdata"):
            self.in_handles[name].value = 0
        self.in_handles["scrub_en"].value = 1
        await start_clock(self.dut)
        await RisingEdge(self.dut.clk)
        self.compare_on = True
        await self.reset(3)
        await self.run(2)               # the cycle after release, then cycle 0
        assert self.spec_cycle == 0

    def at(self, bench_cycle, action):
        """Call action(bench) at the start of bench_cycle, before that cycle's inputs are driven."""
        self.hooks.setdefault(bench_cycle, []).append(action)

    def during(self, bench_cycle, action):
        """Await action(bench), a coroutine function, in bench_cycle after its inputs are driven
        and before its falling edge; it may set bench.rst_n low (a reset asserted in mid-cycle),
        and the model then takes the cycle as one in which reset is asserted."""
        self.mid_cycle.setdefault(bench_cycle, []).append(action)

    def upset_at(self, bench_cycle, path, replica, bit):
        """Flip one bit of one replica of a triplicated register for the whole of bench_cycle."""
        self.upsets.setdefault(bench_cycle, []).append((path, replica, bit))

    def flop_upset_at(self, bench_cycle, path, bit, register, register_bit):
        """Flip bit of the unprotected flop vector at path for bench_cycle on, and the model's
        register (a name of model.top_model.UNPROTECTED) with it: one single-event upset."""
        self.flop_upsets.setdefault(bench_cycle, []).append((path, bit, register, register_bit))

    def phase_of(self, spec_cycle):
        return spec_cycle % self.frame_len

    def spec_to_bench(self, spec_cycle):
        """Bench cycle of a spec cycle after the current reset (once cycle 0 has been seen)."""
        return self.cycle0_bench + spec_cycle

    # ------------------------------------------------------------------ one cycle
    async def one_cycle(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        self.bench_cycle += 1
        for action in self.hooks.pop(self.bench_cycle, []):
            action(self)
        rst_n = self.rst_n
        if not rst_n or not self.rst_prev:
            spec = None
        elif self.spec_cycle is None:
            spec = 0
            self.cycle0_bench = self.bench_cycle
        else:
            spec = self.spec_cycle + 1
        self.spec_cycle = spec
        self.rst_prev = rst_n

        wr_req, wr_fields = self.wr.drive(spec)
        rd_req, rd_fields = self.rd.drive(spec)
        inputs = {
            "rst_n": rst_n, "wr_req": wr_req, "wr_addr": wr_fields["addr"],
            "wr_data": wr_fields["data"], "wr_inject": wr_fields["inject"],
            "rd_req": rd_req, "rd_addr": rd_fields["addr"], "scrub_en": self.scrub_en,
            "init_req": self.init_req, "count_clr": self.count_clr, "mem_rdata": self.mem_rdata,
        }
        for name, value in inputs.items():
            self.in_handles[name].value = value

        upsets = self.upsets.pop(self.bench_cycle, [])
        flop_upsets = self.flop_upsets.pop(self.bench_cycle, [])
        forced = []
        flipped = []
        if upsets or flop_upsets:
            await ReadWrite()
        for path, replica, bit in upsets:
            target = self.handle(path)
            forced.append(flip_bit(target, replica_bit(target, 3 if self.tmr else 1, replica,
                                                       bit)))
        for path, bit, register, register_bit in flop_upsets:
            flipped.append(flip_bit(self.handle(path), bit))
            self.model.upset(register, register_bit)
        for action in self.mid_cycle.pop(self.bench_cycle, []):
            await action(self)
        if not self.rst_n and rst_n:
            # Reset asserted in mid-cycle: rst_n low from here on, the cycle is a reset cycle.
            rst_n = inputs["rst_n"] = 0

        await FallingEdge(dut.clk)
        check_landed(forced, "replica upset")
        check_landed(flipped, "flop upset")
        got = {name: int(handle.value) for name, handle in self.out_handles.items()}
        if rst_n:
            assert self.model.cycle_no == spec, \
                f"model cycle {self.model.cycle_no} against bench cycle number {spec}"
        expected = self.model.cycle(upset=bool(forced), **inputs)
        if self.compare_on:
            self.compare(got, expected, spec)
        if self.keep_log:
            self.log.append((self.bench_cycle, spec, got))

        # Scoreboard: grant-to-data latency of every read, from the design's own outputs.
        if not rst_n:
            self.gnt_fifo.clear()
        else:
            if got["rd_valid"]:
                assert self.gnt_fifo, f"cycle {self.bench_cycle}: rd_valid with no read granted"
                self.latencies.append(self.bench_cycle - self.gnt_fifo.popleft())
            if got["rd_gnt"]:
                self.gnt_fifo.append(self.bench_cycle)
        self.wr.observe(got["wr_gnt"], self.bench_cycle, spec)
        self.rd.observe(got["rd_gnt"], self.bench_cycle, spec)
        self.mem_rdata = self.sram.clock(self.bench_cycle, got["mem_en"], got["mem_we"],
                                         got["mem_addr"], got["mem_wdata"])
        assert not self.sram.bad_accesses, f"access outside the memory: {self.sram.bad_accesses}"

    def compare(self, got, expected, spec):
        for name, value in expected.items():
            qualifier = QUALIFIED.get(name)
            if qualifier is not None and not expected[qualifier]:
                continue
            if got[name] != value:
                phase = "reset" if spec is None else self.phase_of(spec)
                diffs = {key: (got[key], expected[key]) for key in expected
                         if got[key] != expected[key]}
                raise AssertionError(
                    f"bench cycle {self.bench_cycle} (spec cycle {spec}, phase {phase}): "
                    f"{name} = {value:#x} expected, design gives {got[name]:#x}; "
                    f"all differences (design, model): {diffs}")

    # ------------------------------------------------------------------ results
    def finish(self, label):
        """Print the read count and latency range; fail unless both ends equal READ_LAT."""
        count = len(self.latencies)
        low = min(self.latencies) if count else None
        high = max(self.latencies) if count else None
        self.dut._log.info("%s: %d reads, grant-to-data latency min %s max %s cycles",
                           label, count, low, high)
        assert count > 0, f"{label}: no read completed"
        assert low == READ_LAT and high == READ_LAT, \
            f"{label}: latency {low}..{high}, expected {READ_LAT}"
        return count, low, high

    async def drain(self):
        """Stop new requests and let granted reads and queued write-backs finish."""
        self.wr.stop()
        self.rd.stop()
        await self.run_until(lambda: not self.wr.busy() and not self.rd.busy(), 200)
        await self.run(READ_LAT + 4 * self.frame_len)

    def mem_writes(self, addr=None, since=0):
        return [acc for acc in self.sram.accesses
                if acc[1] and acc[0] >= since and (addr is None or acc[2] == addr)]

    def responses(self, since=0):
        """(bench cycle, rd_data, rd_corrected, rd_uncorrectable, rd_addr_err) of every rd_valid."""
        return [(cyc, got["rd_data"], got["rd_corrected"], got["rd_uncorrectable"],
                 got["rd_addr_err"]) for cyc, _, got in self.log
                if cyc >= since and got["rd_valid"]]

    def pulses(self, name, since=0):
        """(bench cycle, outputs) of every cycle in which output name was high."""
        return [(cyc, got) for cyc, _, got in self.log if cyc >= since and got[name]]

    def queue_has(self, addr):
        """The model holds a pending write-back of addr."""
        return any(entry[0] == addr for entry in self.model.queue.entries)

    def events(self, kind):
        return [event for event in self.model.events if event[0] == kind]
