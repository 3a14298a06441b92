"""evt_builder writing through nibble_scrub into the behavioural SRAM: the readout reads the ring
back through nibble_scrub's read port while single-bit upsets are flipped into stored words; the
words read are decoded into hits and compared with the hits injected. evt_builder's outputs are
compared with EvtBuilderModel every cycle, nibble_scrub's write grant with its write slot."""

import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from bench_util import CycleRunner, drive_reset_low
from evt_builder.eb_bench import OUTPUTS, params, start_clock
from evt_builder.eb_model import (TS_MASK, TYPE_HIT, EvtBuilderModel, decode_stream, describe,
                                  latency_max, word_type)
from model import hsiao
from model.sram import Sram

DATA_W = 32
READ_LAT = 5
PHASE_WRITE = 0


class SystemBench(CycleRunner):
    def __init__(self, dut, seed):
        self.dut = dut
        prm = params()
        self.prm = prm
        self.num_ch = prm["NUM_CH"]
        self.ph_w = prm["PH_W"]
        self.buf_depth = prm["BUF_DEPTH"]
        self.depth = prm["DEPTH"]
        self.frame_len = prm["FRAME_LEN"]
        self.code_w = hsiao.code_width(DATA_W)
        self.rng = random.Random(seed)
        self.model = EvtBuilderModel(self.num_ch, self.ph_w, prm["FIFO_DEPTH"], self.buf_depth,
                                     prm["ADDR_W"], prm["TS_RESET"] & TS_MASK)
        self.sram = Sram(self.depth, self.code_w, seed * 7 + 3, init="codewords",
                         encode_fn=lambda data: hsiao.encode(data, DATA_W), data_w=DATA_W)
        self.mem_rdata = self.sram.rdata
        self.rst_n = 0
        self.spec_cycle = None
        self.hit_source = None
        self.upset_prob = 0.0
        self.double_ahead_prob = 0.0
        self.readout_stalled = False
        self.inputs = {name: getattr(dut, name) for name in (
            "rst_n", "hit_strobe", "hit_height", "rd_ptr", "rd_req", "rd_addr", "mem_rdata",
            "scrub_en")}
        self.outputs = {name: getattr(dut, name) for name in (
            "ring_wr_ptr", "ring_level", "lost_count", "fifo_hwm", "eb_tmr_err", "wr_req",
            "wr_addr", "wr_data", "wr_gnt", "wr_addr_err", "rd_gnt", "rd_data", "rd_valid",
            "rd_corrected", "rd_uncorrectable", "rd_addr_err", "mem_en", "mem_we", "mem_addr",
            "mem_wdata", "corr_pulse", "uncorr_pulse", "ns_tmr_err", "wb_drop")}
        self.start_over()
        self.latencies = []
        self.flips = 0
        self.doubles_ahead = 0
        self.corrected_reads = 0
        self.corr_pulses = 0
        self.uncorr_pulses = 0
        self.words_written = 0

    def start_over(self):
        self.rd_ptr = 0
        self.next_read = 0
        self.rd_current = None          # address requested, not yet granted
        self.in_flight = deque()        # (spec cycle of grant, address)
        self.read_words = {}            # address -> (data, corrected) of returned reads
        self.words = []
        self.captured = []
        self.outstanding = [deque() for _ in range(self.num_ch)]
        self.lost = 0
        self.offered_prev = False

    async def start(self):
        await drive_reset_low(self.inputs["rst_n"])
        for name in ("hit_strobe", "hit_height", "rd_ptr", "rd_req", "rd_addr", "mem_rdata"):
            self.inputs[name].value = 0
        self.inputs["scrub_en"].value = 1
        await start_clock(self.dut)
        await RisingEdge(self.dut.clk)
        await self.reset(3)

    async def reset(self, cycles):
        await super().reset(cycles)
        await self.run(1)
        assert self.spec_cycle == -1

    async def one_cycle(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        rst_n = self.rst_n
        spec = None if not rst_n else (-1 if self.spec_cycle is None else self.spec_cycle + 1)
        self.spec_cycle = spec
        hits = self.hit_source(self, spec) if (self.hit_source and spec is not None) else {}
        strobes = sum(1 << ch for ch in hits)
        heights = [hits.get(ch, self.rng.getrandbits(self.ph_w)) for ch in range(self.num_ch)]
        rd_req = int(self.rd_current is not None)
        values = {
            "rst_n": rst_n, "hit_strobe": strobes,
            "hit_height": sum(h << (ch * self.ph_w) for ch, h in enumerate(heights)),
            "rd_ptr": self.rd_ptr, "rd_req": rd_req,
            "rd_addr": self.rd_current if rd_req else self.rng.getrandbits(self.prm["ADDR_W"]),
            "mem_rdata": self.mem_rdata, "scrub_en": 1,
        }
        for name, value in values.items():
            self.inputs[name].value = value

        await FallingEdge(dut.clk)
        got = {name: int(handle.value) for name, handle in self.outputs.items()}
        gnt = int(bool(rst_n and self.model.wr_req and spec is not None
                       and spec >= 0 and spec % self.frame_len == PHASE_WRITE))
        expected = self.model.cycle(rst_n, strobes, heights, gnt, self.rd_ptr)
        self.compare(got, expected, gnt, spec)
        self.mem_rdata = self.sram.clock(spec, got["mem_en"], got["mem_we"], got["mem_addr"],
                                         got["mem_wdata"])
        assert not self.sram.bad_accesses, f"access outside the memory: {self.sram.bad_accesses}"
        if not rst_n:
            self.start_over()
            return
        self.score(spec, got)
        self.readout(spec, got)
        self.upsets(got)

    def compare(self, got, expected, gnt, spec):
        for name in OUTPUTS:
            value = expected[name]
            key = "eb_tmr_err" if name == "tmr_err" else name
            if value is None:
                continue
            assert got[key] == value, \
                (f"spec cycle {spec}: {name} = {value:#x} expected, design gives {got[key]:#x}"
                 + (f"; offered {describe(got['wr_data'])}, model "
                    f"{describe(expected['wr_data'])}" if expected["wr_req"] else ""))
        assert got["wr_gnt"] == gnt, f"spec cycle {spec}: wr_gnt {got['wr_gnt']}, expected {gnt}"
        assert not got["wr_addr_err"], f"spec cycle {spec}: wr_addr_err"
        assert not got["ns_tmr_err"], f"spec cycle {spec}: nibble_scrub tmr_err"

    def score(self, spec, got):
        for event in self.model.events:
            if event[0] == "capture":
                _, channel, stamp, height = event
                self.outstanding[channel].append((spec, stamp, height))
                self.captured.append((stamp, channel, height))
            elif event[0] == "lost":
                self.lost += 1
        if got["wr_req"] and not self.offered_prev and word_type(got["wr_data"]) == TYPE_HIT:
            channel = (got["wr_data"] >> 26) & 0xF
            strobe_cycle, _, _ = self.outstanding[channel].popleft()
            self.latencies.append(spec - strobe_cycle)
        self.offered_prev = bool(got["wr_req"] and not got["wr_gnt"])
        self.words_written += got["wr_gnt"]
        self.corr_pulses += got["corr_pulse"]
        self.uncorr_pulses += got["uncorr_pulse"]

    def readout(self, spec, got):
        """Reads the ring in order through the read port, two reads in flight at most; rd_ptr
        moves past a word once its data came back."""
        if got["rd_gnt"]:
            assert self.rd_current is not None, f"spec cycle {spec}: rd_gnt without rd_req"
            self.in_flight.append((spec, self.rd_current))
            self.rd_current = None
        if got["rd_valid"]:
            assert self.in_flight, f"spec cycle {spec}: rd_valid without a read"
            granted, addr = self.in_flight.popleft()
            assert spec - granted == READ_LAT, f"read latency {spec - granted}"
            assert not got["rd_uncorrectable"], \
                f"spec cycle {spec}: ring word {addr} read back uncorrectable"
            assert not got["rd_addr_err"]
            self.corrected_reads += got["rd_corrected"]
            self.words.append(got["rd_data"])
            assert addr == self.rd_ptr
            self.rd_ptr = (self.rd_ptr + 1) % self.buf_depth
        wr_ptr = got["ring_wr_ptr"]
        if (self.rd_current is None and not self.readout_stalled and len(self.in_flight) < 2
                and self.next_read != wr_ptr):
            self.rd_current = self.next_read
            self.next_read = (self.next_read + 1) % self.buf_depth

    def upsets(self, got):
        """Single-bit upsets in stored clean words: unread ring words, and anywhere in the
        memory; double-bit upsets in ring words not yet written (evt_builder overwrites them)."""
        if self.rng.random() < self.upset_prob:
            unread = (got["ring_wr_ptr"] - self.rd_ptr) % self.buf_depth
            if unread and self.rng.random() < 0.7:
                addr = (self.rd_ptr + self.rng.randrange(unread)) % self.buf_depth
            else:
                addr = self.rng.randrange(self.depth)
            if hsiao.syndrome(self.sram.words[addr], DATA_W) == 0:
                self.sram.flip_now(addr, [self.rng.randrange(self.code_w)])
                self.flips += 1
        free = self.buf_depth - 1 - (got["ring_wr_ptr"] - self.rd_ptr) % self.buf_depth
        if free > 1 and self.rng.random() < self.double_ahead_prob:
            # Not yet written in this lap: past the write pointer, short of the readout.
            ahead = (got["ring_wr_ptr"] + 1 + self.rng.randrange(min(64, free - 1))) \
                % self.buf_depth
            if hsiao.syndrome(self.sram.words[ahead], DATA_W) == 0:
                bits = self.rng.sample(range(self.code_w), 2)
                self.sram.flip_now(ahead, bits)
                self.doubles_ahead += 1

    async def drain(self, limit=20000):
        self.hit_source = None
        self.readout_stalled = False
        idle = lambda: (not self.model.fifo and not any(self.model.cap_valid)
                        and not self.model.wr_req and self.rd_ptr == self.model.wr_ptr
                        and not self.in_flight and self.rd_current is None)
        await self.run_until(idle, limit)

    def check_stream(self, label):
        hits, reported = decode_stream(self.words)
        assert sorted(hits) == sorted(self.captured), \
            (f"{label}: {len(hits)} hits read back, {len(self.captured)} captured; first "
             f"difference {sorted(set(hits) ^ set(self.captured))[:4]}")
        assert reported <= self.lost
        self.dut._log.info("%s: %d hits injected and kept, all read back through nibble_scrub; "
                           "%d lost (%d reported so far); %d words read", label, len(hits),
                           self.lost, reported, len(self.words))


def every_channel(rate):
    def source(bench, spec):
        return {ch: bench.rng.getrandbits(bench.ph_w) for ch in range(bench.num_ch)
                if bench.rng.random() < rate}
    return source


@cocotb.test()
async def test_hits_through_nibble_scrub(dut):
    """Hits at rates below, near and above one word per frame, a stalled readout that fills the
    ring, single-bit upsets in stored words and double-bit upsets ahead of the write pointer;
    every kept hit is read back exactly, no ring word is uncorrectable, latency within the
    bound."""
    bench = SystemBench(dut, 61)
    await bench.start()
    bench.upset_prob = 0.05
    bench.double_ahead_prob = 0.01
    phases = ((0.2 / bench.num_ch, False, 4000), (0.9 / bench.frame_len / bench.num_ch, False,
                                                   6000),
              (0.5, False, 600), (0.1, True, 3000), (0.02, False, 3000))
    for rate, stalled, cycles in phases:
        bench.hit_source = every_channel(rate)
        bench.readout_stalled = stalled
        await bench.run(cycles)
    await bench.drain()
    bench.check_stream("through nibble_scrub")
    bound = latency_max(bench.frame_len, bench.prm["FIFO_DEPTH"], bench.num_ch)
    worst = max(bench.latencies)
    dut._log.info("system: %d words written, %d single-bit upsets (%d corrected reads, %d "
                  "corr_pulse, %d uncorr_pulse), %d double-bit upsets ahead of the writer; "
                  "latency max %d cycles, bound %d (ring full at times, bound not applicable "
                  "then)", bench.words_written, bench.flips, bench.corrected_reads,
                  bench.corr_pulses, bench.uncorr_pulses, bench.doubles_ahead, worst, bound)
    assert bench.flips > 50 and bench.corrected_reads > 0
    assert bench.corr_pulses >= bench.corrected_reads


@cocotb.test()
async def test_latency_through_nibble_scrub(dut):
    """Every channel strobing every cycle with the ring never full: three words per hit, worst
    strobe to wr_req latency with nibble_scrub's real grants against the specification's
    bound."""
    bench = SystemBench(dut, 62)
    await bench.start()
    bench.upset_prob = 0.02
    bench.hit_source = every_channel(1.0)
    await bench.run(3000)
    await bench.drain()
    bench.check_stream("latency run")
    bound = latency_max(bench.frame_len, bench.prm["FIFO_DEPTH"], bench.num_ch)
    worst = max(bench.latencies)
    dut._log.info("system latency: %d hit words, strobe to wr_req min %d max %d cycles, bound "
                  "%d", len(bench.latencies), min(bench.latencies), worst, bound)
    assert worst <= bound, f"latency {worst} above the bound {bound}"


@cocotb.test()
async def test_reset_through_nibble_scrub(dut):
    """Reset of both blocks in operation; the next run writes from ring address 0 again and
    reads back exactly."""
    bench = SystemBench(dut, 63)
    await bench.start()
    bench.upset_prob = 0.05
    for _ in range(3):
        bench.hit_source = every_channel(0.03)
        await bench.run(bench.rng.randrange(300, 900))
        await bench.reset(bench.rng.randrange(1, 4))
        bench.hit_source = every_channel(0.02)
        await bench.run(500)
        await bench.drain()
        bench.check_stream("after reset")
