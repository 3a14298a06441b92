"""evt_builder bench: hit source, grant driver in the style of nibble_scrub's frame, readout
pointer, buffer memory, reference model and a scoreboard that compares every output every cycle.

Inputs are driven just after each rising edge, wr_gnt at the falling edge from the model's
predicted wr_req (nibble_scrub's grant is wr_req gated by its write slot); outputs are sampled
at the falling edge.
"""

import json
import os
import random
from collections import deque

from cocotb.triggers import FallingEdge, ReadWrite, RisingEdge

import bench_util
from bench_util import CycleRunner, check_landed, drive_reset_low, flip_bit, replica_bit
from evt_builder.eb_model import (TS_MASK, EvtBuilderModel, decode_stream, describe,
                                  latency_max, word_type, TYPE_HIT)

CLOCK_PERIOD_NS = 20
DEFAULT_PARAMS = {"NUM_CH": 16, "PH_W": 12, "FIFO_DEPTH": 32, "BUF_DEPTH": 4096, "ADDR_W": 12,
                  "TMR_CTRL": 1, "TS_RESET": 0, "FRAME_LEN": 4}
OUTPUTS = ("wr_req", "wr_addr", "wr_data", "ring_wr_ptr", "ring_level", "lost_count",
           "fifo_hwm", "tmr_err")

def tmr_registers(params):
    """Replicas of every triplicated register and the bits per replica (specification, "Triple
    modular redundancy")."""
    num_ch = params["NUM_CH"]
    count_w = (params["FIFO_DEPTH"]).bit_length()      # log2(FIFO_DEPTH) + 1
    return {
        "u_timestamp.u_time_tmr.replica_q": 44,
        "u_capture.u_valid_tmr.replica_q": num_ch,
        # The age matrix without its always-zero diagonal.
        "u_age_arb.u_age_tmr.replica_q": num_ch * (num_ch - 1),
        "u_age_arb.u_rr_tmr.replica_q": max(1, (num_ch - 1).bit_length()),
        # The pick register: a valid bit and a channel number.
        "u_age_arb.u_pick_tmr.replica_q": 1 + max(1, (num_ch - 1).bit_length()),
        "u_packer.u_state_tmr.replica_q": 1 + 1 + 30 + 26 + num_ch.bit_length() + 1,
        "u_packer.u_lost_tmr.replica_q": 32,
        "u_fifo.u_ptr_tmr.replica_q": 2 * count_w,
        "u_fifo.u_hwm_tmr.replica_q": count_w,
        "u_ring_writer.u_ring_tmr.replica_q": 1 + params["ADDR_W"],
    }


def params():
    merged = dict(DEFAULT_PARAMS)
    merged.update(json.loads(os.environ.get("NS_EB_PARAMS", "{}")))
    return merged


async def start_clock(dut):
    """Start clk once per cocotb test, on the period grid counted from time 0."""
    await bench_util.start_clock(dut, CLOCK_PERIOD_NS)


class GrantDriver:
    """A write grant only in the write slot, cycle n with (n - phase) mod FRAME_LEN = 0, and only
    with wr_req (nibble_scrub's rule), unless told otherwise:
    skip_prob: a write slot is left without grant (never more than one grant per frame);
    spurious: wr_gnt also high in write slots without wr_req (must be ignored)."""

    def __init__(self, rng, frame_len, phase=0):
        self.rng = rng
        self.frame_len = frame_len
        self.phase = phase
        self.skip_prob = 0.0
        self.spurious = False
        self.stalled = False

    def slot(self, spec_cycle):
        return spec_cycle is not None and (spec_cycle - self.phase) % self.frame_len == 0

    def grant(self, spec_cycle, wr_req):
        if not self.slot(spec_cycle) or self.stalled:
            return 0
        if self.skip_prob and self.rng.random() < self.skip_prob:
            return 0
        return int(bool(wr_req) or self.spurious)


class Readout:
    """The readout's pointer: reads unread words of the buffer, at most one per period cycles,
    never past the write pointer; stalled holds it."""

    def __init__(self, buf_depth):
        self.buf_depth = buf_depth
        self.ptr = 0
        self.period = 1
        self.wait = 0
        self.stalled = False
        self.words = []

    def restart(self):
        self.ptr = 0
        self.wait = 0
        self.words = []

    def step(self, wr_ptr, buffer):
        if self.stalled or self.ptr == wr_ptr:
            return
        if self.wait > 0:
            self.wait -= 1
            return
        self.words.append(buffer[self.ptr])
        self.ptr = (self.ptr + 1) % self.buf_depth
        self.wait = self.period - 1


class Bench(CycleRunner):
    """Drives evt_builder, runs EvtBuilderModel beside it and compares every output."""

    def __init__(self, dut, seed, grant_phase=0):
        self.dut = dut
        self.params = params()
        prm = self.params
        self.num_ch = prm["NUM_CH"]
        self.ph_w = prm["PH_W"]
        self.fifo_depth = prm["FIFO_DEPTH"]
        self.buf_depth = prm["BUF_DEPTH"]
        self.addr_w = prm["ADDR_W"]
        self.tmr = prm["TMR_CTRL"]
        self.frame_len = prm["FRAME_LEN"]
        self.rng = random.Random(seed)
        self.model = EvtBuilderModel(self.num_ch, self.ph_w, self.fifo_depth, self.buf_depth,
                                     self.addr_w, prm["TS_RESET"] & TS_MASK)
        self.grants = GrantDriver(random.Random(seed * 13 + 1), self.frame_len, grant_phase)
        self.readout = Readout(self.buf_depth)
        self.rst_n = 0
        self.spec_cycle = None
        self.bench_cycle = 0
        self.hits = {}                  # spec cycle -> {channel: height}
        self.hit_source = None          # callable(bench, spec cycle) -> {channel: height}
        self.upsets = {}
        self.upset_count = 0
        self.tmr_err_expected = 0
        self.compare_on = False
        self.strobe_in_reset = True
        self.in_handles = {name: getattr(dut, name) for name in
                           ("rst_n", "hit_strobe", "hit_height", "wr_gnt", "rd_ptr")}
        self.out_handles = {name: getattr(dut, name) for name in OUTPUTS}
        self.start_over()
        self.latency_bound = latency_max(self.frame_len, self.fifo_depth, self.num_ch)
        self.latencies = []
        self.words_written_total = 0

    # ------------------------------------------------------------------ bookkeeping
    def start_over(self):
        """Forget everything before a reset: the block discards it."""
        self.buffer = {}
        self.readout.restart()
        self.outstanding = [deque() for _ in range(self.num_ch)]   # captures not yet offered
        self.captured = []              # (stamp, channel, height) since reset
        self.lost = 0
        self.strobes = 0
        self.written = []               # (spec cycle, addr, word) of every accepted write
        self.offered_prev = False

    # ------------------------------------------------------------------ control
    async def start(self, reset_cycles=3):
        """Reset low from before the first clock edge (a real falling edge of rst_n), clock
        running; then release and run the release cycle, so that spec cycle 0 comes next."""
        await drive_reset_low(self.in_handles["rst_n"])
        for name in ("hit_strobe", "hit_height", "wr_gnt", "rd_ptr"):
            self.in_handles[name].value = 0
        await start_clock(self.dut)
        await RisingEdge(self.dut.clk)
        self.compare_on = True
        await self.reset(reset_cycles)

    async def reset(self, cycles):
        """rst_n low for cycles cycles, then the release cycle (spec cycle -1)."""
        await super().reset(cycles)
        await self.run(1)
        assert self.spec_cycle == -1

    def hit_at(self, spec_cycle, channel, height=None):
        if height is None:
            height = self.rng.getrandbits(self.ph_w)
        self.hits.setdefault(spec_cycle, {})[channel] = height

    def upset_at(self, spec_cycle, path, replica, bit):
        self.upsets.setdefault(spec_cycle, []).append((path, replica, bit))

    # ------------------------------------------------------------------ one cycle
    async def one_cycle(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        self.bench_cycle += 1
        rst_n = self.rst_n
        if not rst_n:
            spec = None
        elif self.spec_cycle is None:
            spec = -1
        else:
            spec = self.spec_cycle + 1
        self.spec_cycle = spec

        hits = {}
        if spec is None and self.strobe_in_reset:
            # Strobes while rst_n is low must be ignored and not counted.
            hits = {ch: 0 for ch in range(self.num_ch) if self.rng.random() < 0.5}
        if spec is not None:
            hits = dict(self.hits.pop(spec, {}))
            if self.hit_source is not None:
                hits.update(self.hit_source(self, spec))
        strobes = 0
        height_bus = 0
        heights = [self.rng.getrandbits(self.ph_w) for _ in range(self.num_ch)]
        for channel, height in hits.items():
            strobes |= 1 << channel
            heights[channel] = height
        for channel, height in enumerate(heights):
            height_bus |= height << (channel * self.ph_w)
        if not rst_n:
            self.readout.restart()
        rd_ptr = self.readout.ptr
        self.in_handles["rst_n"].value = rst_n
        self.in_handles["hit_strobe"].value = strobes
        self.in_handles["hit_height"].value = height_bus
        self.in_handles["rd_ptr"].value = rd_ptr

        forced = []
        upsets = self.upsets.pop(spec, []) if spec is not None else []
        if upsets:
            await ReadWrite()
            for path, replica, bit in upsets:
                target = self.handle(path)
                forced.append(flip_bit(target, replica_bit(target, 3 if self.tmr else 1,
                                                           replica, bit)))

        await FallingEdge(dut.clk)
        check_landed(forced, "replica upset")
        got = {name: int(handle.value) for name, handle in self.out_handles.items()}
        predicted_req = self.model.wr_req if rst_n else False
        gnt = self.grants.grant(spec, predicted_req)
        self.in_handles["wr_gnt"].value = gnt
        expected = self.model.cycle(rst_n, strobes, heights, gnt, rd_ptr)
        expected["tmr_err"] = self.tmr_err_expected
        self.tmr_err_expected = int(bool(forced) and self.tmr == 1)
        self.upset_count += len(forced)
        if self.compare_on:
            self.compare(got, expected, spec)
        if not rst_n:
            self.start_over()
            return
        self.score(spec, strobes, got, gnt)

    def compare(self, got, expected, spec):
        for name in OUTPUTS:
            value = expected[name]
            if value is None:
                continue
            if got[name] != value:
                diffs = {key: (got[key], expected[key]) for key in OUTPUTS
                         if expected[key] is not None and got[key] != expected[key]}
                extra = ""
                if expected["wr_req"]:
                    extra = (f"; offered word: design {describe(got['wr_data'])}, "
                             f"model {describe(expected['wr_data'])}")
                raise AssertionError(
                    f"spec cycle {spec}: {name} = {value:#x} expected, design gives "
                    f"{got[name]:#x}; all differences (design, model): {diffs}{extra}")

    def score(self, spec, strobes, got, gnt):
        """Model events, hit latency from the design's own outputs, buffer and readout."""
        self.strobes += bin(strobes).count("1")
        for event in self.model.events:
            if event[0] == "capture":
                _, channel, stamp, height = event
                self.outstanding[channel].append((spec, stamp, height))
                self.captured.append((stamp, channel, height))
            elif event[0] == "lost":
                self.lost += 1
        if got["wr_req"] and not self.offered_prev:
            word = got["wr_data"]
            if word_type(word) == TYPE_HIT:
                channel = (word >> 26) & 0xF
                assert self.outstanding[channel], \
                    f"spec cycle {spec}: {describe(word)} offered with no capture outstanding"
                strobe_cycle, stamp, height = self.outstanding[channel].popleft()
                assert (word >> 12) & 0x3FFF == stamp & 0x3FFF and word & 0xFFF == height, \
                    (f"spec cycle {spec}: {describe(word)} offered for capture "
                     f"{stamp:#x}/{height:#x}")
                self.latencies.append(spec - strobe_cycle)
        accepted = bool(got["wr_req"] and gnt)
        self.offered_prev = bool(got["wr_req"]) and not accepted
        if accepted:
            # Independent of the model: the ring is written in order, and never the word that
            # would make the ring look empty, i.e. one word always stays free.
            addr = got["wr_addr"]
            if self.written:
                assert addr == (self.written[-1][1] + 1) % self.buf_depth, \
                    f"spec cycle {spec}: write to {addr} after {self.written[-1][1]}"
            else:
                assert addr == 0, f"spec cycle {spec}: first write after reset to {addr}"
            assert self.readout.ptr >= self.buf_depth or \
                (addr + 1 - self.readout.ptr) % self.buf_depth != 0, \
                f"spec cycle {spec}: write to {addr} fills the ring (readout at {self.readout.ptr})"
            self.buffer[addr] = got["wr_data"]
            self.written.append((spec, got["wr_addr"], got["wr_data"]))
            self.words_written_total += 1
        self.readout.step(self.model.wr_ptr, self.buffer)

    # ------------------------------------------------------------------ checks
    async def drain(self, limit=None, flush_hit=True):
        """Stop the hit source and let every captured hit reach the readout. flush_hit: one last
        isolated hit, so that a pending lost-hit count is reported in the stream."""
        self.hit_source = None
        if limit is None:
            limit = ((self.fifo_depth + 3 * self.num_ch + 8) * self.frame_len * 4
                     + self.buf_depth * self.readout.period + 200)
        self.readout.stalled = False
        idle = lambda: (not self.model.fifo and not any(self.model.cap_valid)
                        and not self.model.wr_req and self.readout.ptr == self.model.wr_ptr)
        await self.run_until(idle, limit)
        if flush_hit and self.model.packer.pending:
            self.hit_at(self.spec_cycle + 2, self.rng.randrange(self.num_ch))
            await self.run(3)
            await self.run_until(idle, limit)

    def check_stream(self, label):
        """Decode what the readout read back into hits and compare with the captured hits; every
        strobe is either captured or lost, and the losses are reported in the stream."""
        assert self.strobes == len(self.captured) + self.lost, \
            f"{label}: {self.strobes} strobes, {len(self.captured)} captured + {self.lost} lost"
        hits, reported = decode_stream(self.readout.words)
        stamps = [stamp for stamp, _, _ in hits]
        for earlier, later in zip(stamps, stamps[1:]):
            assert (later - earlier) & TS_MASK < 1 << 43, \
                f"{label}: hit timestamps decrease: {earlier:#x} then {later:#x}"
        assert sorted(hits) == sorted(self.captured), \
            (f"{label}: {len(hits)} hits read back, {len(self.captured)} captured; first "
             f"difference {sorted(set(hits) ^ set(self.captured))[:4]}")
        assert self.model.packer.lost_total == self.lost
        assert reported == self.lost, \
            f"{label}: status words report {reported} lost hits, {self.lost} were lost"
        self.dut._log.info("%s: %d strobes, %d hits written and read back, %d lost and "
                           "reported, %d words", label, self.strobes, len(hits), self.lost,
                           len(self.readout.words))

    def check_latency(self, label):
        """Worst strobe to wr_req latency against the specification's bound."""
        assert self.latencies, f"{label}: no hit word offered"
        worst = max(self.latencies)
        self.dut._log.info("%s: %d hit words, strobe to wr_req latency min %d max %d cycles, "
                           "bound %d", label, len(self.latencies), min(self.latencies), worst,
                           self.latency_bound)
        assert worst <= self.latency_bound, \
            f"{label}: latency {worst} cycles above the bound {self.latency_bound}"
        return worst
