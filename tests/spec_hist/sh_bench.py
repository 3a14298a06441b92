"""spec_hist bench: event source, period_end strobes, readout consumer, the two behavioural 1R1W
SRAM banks with upset injection, single-replica upsets in the TMR registers, upsets of the
unprotected read data registers (stage C's raw word, the readout's Y raw word), the reference
model, a scoreboard of every readout against the plain tally, and a comparison of every output
with the model in every cycle.

Every output of the block is registered, so outputs are sampled at the falling edge and the
inputs of that cycle driven right after; the SRAMs' read data of a read in cycle t is driven
just after the rising edge that starts cycle t+1, and is random in a cycle that follows no
read. Replica and register upsets are deposited just after a rising edge, so that the logic of
that cycle sees them and the next edge overwrites a register that loads in every cycle.
"""

import json
import os
import random

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadWrite, RisingEdge, Timer
from cocotb.utils import get_sim_steps, get_sim_time

from model import hsiao
from spec_hist import sh_stim
from spec_hist.sh_model import (ACCUM, CLEAR, DRAIN, HDR_WORDS, INIT, READOUT, STATE_NAMES,
                                Params, ShModel, describe_word, header_fields)
from spec_hist.sh_sram import COLLISION_RANDOM, Sram1r1w

CLOCK_PERIOD_NS = 20
OUTPUTS = ("in_ready", "out_valid", "out_data", "out_uncorr", "out_last",
           "mem0_rd_en", "mem0_rd_addr", "mem0_wr_en", "mem0_wr_addr", "mem0_wr_data",
           "mem1_rd_en", "mem1_rd_addr", "mem1_wr_en", "mem1_wr_addr", "mem1_wr_data",
           "corr_pulse", "uncorr_pulse", "err_bank", "err_bin", "acc_bank", "swap_pending",
           "tmr_err")
INPUTS = ("rst_n", "in_valid", "in_value", "bin_offset", "bin_shift", "period_end",
          "out_ready", "mem0_rd_data", "mem1_rd_data")
# The TMR registers of the specification's "Triple modular redundancy" table.
CTRL_TMR = "u_bank_ctrl.u_ctrl_tmr.replica_q"
RO_TMR = "u_readout.u_ro_tmr.replica_q"
# The read data registers of the specification's unprotected-register table, loaded from the
# read pins with nothing but the bank multiplexer before them.
C_RAW = "u_accum.raw_word_c"
RO_RAW = "u_readout.raw_word_y"


def build_params():
    return json.loads(os.environ.get("NS_SH_PARAMS", "{}"))


def params():
    return Params.from_dict(build_params())


def tmr_registers(prm):
    """Each TMR register of the specification and its bits per replica."""
    return {CTRL_TMR: prm.ctrl_bits(), RO_TMR: prm.ro_bits()}


_clock = {"task": None}


async def start_clock(dut):
    """One clock for the whole simulation, started on the period grid from time 0."""
    task = _clock["task"]
    if task is not None and not task.done():
        return
    period = get_sim_steps(CLOCK_PERIOD_NS, "ns")
    wait = (-get_sim_time("step")) % period
    if wait:
        await Timer(wait, "step")
    _clock["task"] = Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start()


class Consumer:
    """out_ready: always (ready_prob 1), never, or at random; or, with a pattern, the pattern's
    level in each cycle."""

    def __init__(self, rng, ready_prob=1.0):
        self.rng = rng
        self.ready_prob = ready_prob
        self.pattern = None             # callable(cycle) -> 0/1, instead of ready_prob

    def ready(self, cycle=None):
        if self.pattern is not None:
            return int(self.pattern(cycle))
        if self.ready_prob >= 1.0:
            return 1
        return int(self.rng.random() < self.ready_prob)


class Bench:
    def __init__(self, dut, seed, offset=0, shift=0, sram_init="raw",
                 collision=COLLISION_RANDOM):
        self.dut = dut
        self.params = params()
        prm = self.params
        self.rng = random.Random(seed)
        self.model = ShModel(prm)
        self.srams = [Sram1r1w(prm.num_bins, prm.code_w, seed * 7 + bank, init=sram_init,
                               encode_fn=lambda d: hsiao.encode(d, prm.bin_count_w),
                               data_w=prm.bin_count_w, collision=collision, name=f"bank {bank}")
                      for bank in (0, 1)]
        self.mapping = sh_stim.Mapping(prm.value_w, prm.num_bins, offset, shift)
        self.consumer = Consumer(random.Random(seed * 3 + 1))
        self.source = None
        self.period_end_at = set()
        self.period_end_fn = None       # callable(bench) -> 0/1, beside period_end_at
        self.rst_n = 0
        self.reset_at = {}              # cycle -> cycles low
        self.cycle = 0
        self.compare_on = False
        self.pending_rdata = [0, 0]
        self.sram_flips = {}            # cycle -> [(bank, bin, mask)]
        self.replica_upsets = {}        # cycle -> [(path, replica, bit)]
        # Upsets of unprotected registers and the same upset in the model:
        # cycle -> [(path, mask, function of the model)]
        self.register_upsets = {}
        self.register_upsets_done = 0
        # Without TMR, a forced register field and the same change in the model:
        # cycle -> [(handle, position, width, value, function of the model)]
        self.mirror_at = {}
        # Inputs driven instead of the source's in some cycles (a source breaking its rules):
        # cycle -> {input: value}
        self.override = {}
        self.tmr_err_expected = 0
        self.upsets_done = 0
        self.replica_upsets_done = 0
        self.in_handles = {name: getattr(dut, name) for name in INPUTS}
        self.out_handles = {name: getattr(dut, name) for name in OUTPUTS}
        # Measurements and tallies (from the design's own pins).
        self.accepted = []              # (cycle, value)
        self.offered_cycles = 0
        self.stall_cycles = 0           # in_valid high, in_ready low, out of reset
        self.valid_cycles = []          # cycles with out_valid high
        self.taken = []                 # (cycle, word, flag, last)
        self.readouts = []              # [(cycle, word, flag, last)] per readout
        self.current = []
        self.swap_cycles = []           # cycles whose end the model swaps at
        self.readout_checks = 0
        self.records_checked = 0        # model.periods_done entries matched with readouts
        self.reports = []               # (cycle, kind, bank, bin) of the design's pulses
        self.prev_outputs = None
        self.tally_check = True         # compare each readout with the plain tally
        self.write_pin_log = False
        self.write_pins = []            # (cycle, bank, addr, data) of every write on the pins
        self.upset_words = set()        # (bank, bin) upset since its last clear

    # ------------------------------------------------------------------ control
    async def start(self, reset_cycles=3):
        """A real falling edge of rst_n, the clock running, outputs compared from the first
        cycle in reset on; then the release, so that the next cycle is the specification's
        cycle 0."""
        self.in_handles["rst_n"].value = 1
        await Timer(1, "ns")
        self.in_handles["rst_n"].value = 0
        for name in INPUTS[1:]:
            self.in_handles[name].value = 0
        await start_clock(self.dut)
        await RisingEdge(self.dut.clk)
        self.compare_on = True
        await self.reset(reset_cycles)

    async def reset(self, cycles):
        """rst_n low for cycles cycles (driven at the falling edge, so the next cycle's outputs
        are at reset), then high; the next cycle is cycle 0."""
        self.rst_n = 0
        await self.run(cycles)
        self.rst_n = 1

    def reset_later(self, cycle, length):
        self.reset_at[cycle] = length

    async def until_state(self, state, limit=200000):
        for _ in range(limit):
            if self.model.state == state:
                return
            await self.one_cycle()
        raise AssertionError(f"cycle {self.cycle}: state {STATE_NAMES[state]} not reached")

    async def until_accum(self, limit=200000):
        await self.until_state(ACCUM, limit)

    def feed(self, bins, gap_prob=0.0, max_gap=3):
        self.source = sh_stim.Source(self.mapping, bins, random.Random(self.rng.random()),
                                     gap_prob=gap_prob, max_gap=max_gap)

    def flip_at(self, cycle, bank, bin_index, bits):
        mask = Sram1r1w.mask_of(bits, self.params.code_w)
        self.sram_flips.setdefault(cycle, []).append((bank, bin_index, mask))

    def replica_upset_at(self, cycle, path, replica, bit):
        self.replica_upsets.setdefault(cycle, []).append((path, replica, bit))

    def register_upset_at(self, cycle, path, mask, apply):
        """Flip the bits of mask in the register at path in cycle, and apply(model) so that
        the model's register holds the same upset."""
        self.register_upsets.setdefault(cycle, []).append((path, mask, apply))

    def handle(self, path):
        obj = self.dut
        for part in path.split("."):
            obj = getattr(obj, part)
        return obj

    # ------------------------------------------------------------------ one cycle
    async def run(self, cycles):
        for _ in range(cycles):
            await self.one_cycle()

    async def one_cycle(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        self.in_handles["mem0_rd_data"].value = self.pending_rdata[0]
        self.in_handles["mem1_rd_data"].value = self.pending_rdata[1]
        forced = []
        upsets = self.replica_upsets.pop(self.cycle, [])
        mirrors = self.mirror_at.pop(self.cycle, [])
        planted = self.register_upsets.pop(self.cycle, [])
        landed = []
        if upsets or mirrors or planted:
            await ReadWrite()
            for path, mask, apply in planted:
                target = self.handle(path)
                value = int(target.value) ^ mask
                target.value = value
                landed.append((target, value))
                apply(self.model)
            for target, pos, width, value, apply in mirrors:
                mask = ((1 << width) - 1) << pos
                target.value = (int(target.value) & ~mask) | (value << pos)
                apply(self.model)
            for path, replica, bit in upsets:
                target = self.handle(path)
                width = len(target) // (3 if self.params.tmr_ctrl else 1)
                value = int(target.value) ^ (1 << (replica * width + bit))
                target.value = value
                forced.append((target, value))

        await FallingEdge(dut.clk)
        for target, value in forced:
            assert int(target.value) == value, "replica upset did not land"
        for target, value in landed:
            assert int(target.value) == value, "register upset did not land"
        self.register_upsets_done += len(landed)
        got = {name: int(handle.value) for name, handle in self.out_handles.items()}
        expected = self.model.outputs()
        expected["tmr_err"] = self.tmr_err_expected
        self.replica_upsets_done += len(forced)
        if self.compare_on:
            self.compare(got, expected)

        # Inputs of this cycle.
        length = self.reset_at.pop(self.cycle, None)
        if length is not None:
            self.rst_n = 0
            self.reset_release = self.cycle + length
        if getattr(self, "reset_release", None) == self.cycle:
            self.rst_n = 1
            self.reset_release = None
        rst_n = self.rst_n
        # tmr_err registers this cycle's disagreement, unless reset falls first.
        self.tmr_err_expected = int(bool(forced) and self.params.tmr_ctrl == 1 and rst_n == 1)
        value = self.source.peek() if self.source is not None else None
        in_valid = int(value is not None)
        period_end = int(self.cycle in self.period_end_at)
        if self.period_end_fn is not None:
            period_end |= self.period_end_fn(self)
        out_ready = self.consumer.ready(self.cycle)
        drive = {"rst_n": rst_n, "in_valid": in_valid,
                 "in_value": value if value is not None else self.rng.getrandbits(
                     self.params.value_w),
                 "bin_offset": self.mapping.offset, "bin_shift": self.mapping.shift,
                 "period_end": period_end, "out_ready": out_ready}
        override = self.override.pop(self.cycle, None)
        if override:
            drive.update(override)
            in_valid = drive["in_valid"]
            value = drive["in_value"] if in_valid else None
        for name, level in drive.items():
            self.in_handles[name].value = level

        # The SRAMs see the design's pins; upsets land before this cycle's accesses, in the
        # model's banks too.
        for bank, bin_index, mask in self.sram_flips.pop(self.cycle, []):
            self.srams[bank].flip_now_mask(bin_index, mask)
            self.model.flip(bank, bin_index, mask)
            self.upsets_done += 1
            self.upset_words.add((bank, bin_index))
        for bank in (0, 1):
            pins = [got[f"mem{bank}_{name}"] for name in ("rd_en", "rd_addr", "wr_en",
                                                            "wr_addr", "wr_data")]
            self.pending_rdata[bank] = self.srams[bank].clock(self.cycle, *pins)
            if pins[2]:
                self.upset_words.discard((bank, pins[3]))
                if self.write_pin_log:
                    self.write_pins.append((self.cycle, bank, pins[3], pins[4]))

        happened = self.model.step(rst_n=rst_n, in_valid=in_valid, in_value=drive["in_value"],
                                   bin_offset=self.mapping.offset,
                                   bin_shift=self.mapping.shift, period_end=period_end,
                                   out_ready=out_ready)
        self.score(got, rst_n, in_valid, value, out_ready, happened)
        self.prev_outputs = got
        self.cycle += 1

    def compare(self, got, expected):
        diffs = {name: (got[name], expected[name]) for name in OUTPUTS
                 if got[name] != expected[name]}
        if diffs:
            state = STATE_NAMES.get(self.model.state, self.model.state)
            detail = ""
            if "out_data" in diffs and self.current is not None:
                index = len(self.current)
                detail = f"; readout word {describe_word(index, expected['out_data'])}"
            raise AssertionError(
                f"cycle {self.cycle} (model state {state}): outputs differ (design, model): "
                f"{ {k: (hex(a), hex(b)) for k, (a, b) in diffs.items()} }{detail}")

    def score(self, got, rst_n, in_valid, value, out_ready, happened):
        """Book-keeping from the design's pins, independent of the model's internals."""
        if not rst_n:
            self.current = []
            self.records_checked = 0
            if self.source is not None:
                self.source.idle_cycle()
            return
        if in_valid:
            self.offered_cycles += 1
            if got["in_ready"]:
                assert self.source is not None and self.source.peek() == value, \
                    f"cycle {self.cycle}: an overriding offer was taken"
                self.source.take()
                self.accepted.append((self.cycle, value))
            else:
                self.stall_cycles += 1
        elif self.source is not None:
            self.source.idle_cycle()
        if got["corr_pulse"] or got["uncorr_pulse"]:
            kind = "corrected" if got["corr_pulse"] else "uncorrectable"
            self.reports.append((self.cycle, kind, got["err_bank"], got["err_bin"]))
        if got["out_valid"]:
            self.valid_cycles.append(self.cycle)
            if out_ready:
                entry = (self.cycle, got["out_data"], got["out_uncorr"], got["out_last"])
                self.taken.append(entry)
                self.current.append(entry)
                if got["out_last"]:
                    self.readouts.append(self.current)
                    self.current = []
                    self.check_readout_against_tally()
        if happened.get("swap"):
            self.swap_cycles.append(self.cycle)

    # ------------------------------------------------------------------ checks
    def check_readout_against_tally(self):
        """A finished readout against the plain tally of its period's events (the model's
        pipeline aside): every bin, the header counts, the mark and the period number. Skipped
        for periods that saw upsets of the bin RAM, whose restarts the model predicts."""
        readout = self.readouts[-1]
        prm = self.params
        assert len(readout) == prm.readout_words, \
            f"readout of {len(readout)} words, {prm.readout_words} expected"
        words = [word for _, word, _, _ in readout]
        head = header_fields(words)
        assert head["mark"] == 0xA5 and head["zero"] == 0, f"header word 0 {words[0]:#x}"
        records = self.model.periods_done
        index = self.records_checked
        self.records_checked += 1
        if not self.tally_check or index >= len(records):
            return
        record = records[index]
        assert (record.number, record.bank) == (head["period"], 1 - self.model.acc_bank), \
            f"readout of period {head['period']} where the tally has period {record.number}"
        counts = [min(record.bins.get(b, 0), prm.count_max) for b in range(prm.num_bins)]
        saturated = sum(max(0, c - prm.count_max) for c in record.bins.values())
        assert words[HDR_WORDS:] == counts, \
            (f"period {head['period']}: bins differ from the tally at "
             f"{[b for b in range(prm.num_bins) if words[HDR_WORDS + b] != counts[b]][:8]}")
        assert (head["events"], head["underflow"], head["overflow"], head["saturated"]) == \
            (record.events, record.underflow, record.overflow, saturated), \
            f"period {head['period']}: header {head} against the tally {record}"
        assert sum(counts) + saturated + record.underflow + record.overflow == record.events
        self.readout_checks += 1

    async def drain(self, limit=200000, end_period=True, finish_source=True):
        """Let the source run out (or, finish_source False, stop it now), let the last events
        settle, end the period and wait for its readout to finish (back in ACCUM with nothing
        pending)."""
        if finish_source:
            for _ in range(limit):
                if self.source is None or (self.source.done and self.source.pending is None):
                    break
                await self.one_cycle()
            else:
                raise AssertionError(f"cycle {self.cycle}: the source did not run out")
        if self.model.state in (INIT, CLEAR):
            # An offer waiting for in_ready stays up until it is taken, in the first ACCUM
            # cycle.
            await self.until_accum(limit)
            await self.run(1)
        self.source = None
        await self.run(8)
        if end_period:
            await self.until_accum(limit)
            self.period_end_at.add(self.cycle)
            await self.run(1)
        await self.until_accum(limit)
        if self.model.pending:
            await self.run(1)
            await self.until_accum(limit)

    def throughput(self, first=0):
        """Events accepted per cycle from the acceptance of event number first to the last
        one: 1.0 when the block took an event in every cycle of that span."""
        accepted = self.accepted[first:]
        if not accepted:
            return 0.0
        return len(accepted) / (accepted[-1][0] - accepted[0][0] + 1)

    def log(self, text, *args):
        self.dut._log.info(text, *args)
