"""hk_uart bench: inputs driven each cycle, replica and data upsets deposited through VPI, every
output compared with the model in every cycle, and a scoreboard of its own that decodes each
frame from the line with the receiver model and checks it against what the bench drove.

Inputs are driven just after each rising edge, upsets deposited in the same time step, outputs
sampled at the falling edge. Over a quiet stretch (no trigger, no pulse, period 0, inside one
bit) the bench may skip cycles: the model then says that no output changes, and an edge monitor
on every output shows that none did.
"""

import copy
import json
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadWrite, RisingEdge, Timer
from cocotb.utils import get_sim_steps, get_sim_time

from hk_uart.hk_frame import FrameError, parse_frame
from hk_uart.hk_model import (DATA_COUNT, DATA_CRC, DATA_OVR_COUNT, DATA_OVR_SAMPLE, DATA_PATHS,
                              DATA_SAMPLE, DATA_SNAPSHOT, MIN_BAUD_DIV, OVR_MAX, TMR_PATHS,
                              HkUartModel, Inputs, Params, majority)
from hk_uart.uart_rx import UartReceiver

CLOCK_PERIOD_NS = 20
CLOCK_HZ = 1e9 / CLOCK_PERIOD_NS
OUTPUTS = ("uart_tx", "busy", "tmr_err")
# A quiet stretch shorter than this is stepped cycle by cycle.
SKIP_MIN = 8


def build_params():
    """Parameters of the build under test, as the pytest file passed them."""
    return json.loads(os.environ.get("NS_HK_PARAMS", "{}"))


_clock = {"task": None}


async def start_clock(dut):
    """One clock per simulation, started on the period grid counted from time 0."""
    task = _clock["task"]
    if task is not None and not task.done():
        return
    period = get_sim_steps(CLOCK_PERIOD_NS, "ns")
    wait = (-get_sim_time("step")) % period
    if wait:
        await Timer(wait, "step")
    _clock["task"] = Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start()


def handle_at(dut, path):
    obj = dut
    for part in path.split("."):
        obj = getattr(obj, part)
    return obj


class Mismatch(AssertionError):
    pass


class EdgeMonitor:
    """Counts the value changes of each output, to show that none happened in a skipped
    stretch."""

    def __init__(self, dut):
        self.changes = {name: 0 for name in OUTPUTS}
        self.tasks = [cocotb.start_soon(self.watch(name, getattr(dut, name))) for name in OUTPUTS]

    async def watch(self, name, handle):
        while True:
            await handle.value_change
            self.changes[name] += 1
            self.last_change = (name, get_sim_time("ns"), str(handle.value))

    def snapshot(self):
        return dict(self.changes)


class Frame:
    """A frame as the scoreboard expects it, from what the bench drove."""

    def __init__(self, start, counter, hk_words, pulse_counts, overruns, div):
        self.start = start
        self.counter = counter
        self.hk_words = hk_words
        self.pulse_counts = pulse_counts
        self.overruns = overruns
        self.div = div
        self.line = []                  # (cycle, level) changes from the first start bit on
        self.end = None

    @property
    def words(self):
        return self.hk_words + self.pulse_counts + [self.overruns]


class Scoreboard:
    """Independent of the model: the start cycle is the cycle before busy rises; the words are
    the hk_in driven then, the pulses driven since the previous start (that start's own cycle
    included) and the requests made while busy was high, each saturating; the frame counter is
    the number of frames completed since reset. Each frame is decoded from the line when busy
    falls and compared."""

    def __init__(self, prm):
        self.prm = prm
        self.enabled = True
        self.frames = []                # checked (Frame, counter, words, receiver)
        self.received = []              # every frame ended: (Frame, receiver)
        self.bit_lengths = []
        self.reset()

    def reset(self):
        self.pulses = [0] * self.prm.num_pulse
        self.overruns = 0
        self.period_count = 0
        self.completed = 0
        self.current = None
        self.pending = None             # (inputs, busy, request) of the cycle before

    def period_tick(self, period):
        """The period counter's rule (specification, "Start and overrun")."""
        if period == 0:
            self.period_count = 0
            return False
        if self.period_count >= period - 1:
            self.period_count = 0
            return True
        self.period_count += 1
        return False

    def observe(self, cycle, inputs, got):
        """One cycle: the inputs driven and the outputs seen in it."""
        if not inputs.rst_n:
            self.reset()
            return
        busy, line = got["busy"], got["uart_tx"]
        if self.pending is not None:
            self.settle(*self.pending, started=bool(busy), cycle=cycle)
        frame = self.current
        if frame is not None:
            if busy:
                if not frame.line or frame.line[-1][1] != line:
                    frame.line.append((cycle, line))
            else:
                frame.end = cycle
                self.current = None
                self.finish(frame)
        request = bool(inputs.trigger) | self.period_tick(inputs.period & self.prm.period_mask)
        self.pending = (inputs, busy, request)

    def settle(self, inputs, busy, request, started, cycle):
        """The tallies of the cycle before, now that this cycle's busy shows whether it was a
        start cycle (busy rises in the cycle after one)."""
        prm = self.prm
        pulses = [(inputs.pulse_in >> index) & 1 for index in range(prm.num_pulse)]
        if started and not busy:
            div = max(inputs.baud_div, MIN_BAUD_DIV)
            self.current = Frame(cycle - 1, self.completed, list(inputs.hk_in),
                                 [min(count, prm.cnt_max) for count in self.pulses],
                                 self.overruns, div)
            self.pulses = pulses
            self.overruns = 0
        else:
            self.pulses = [count + pulse for count, pulse in zip(self.pulses, pulses)]
            if request and busy:
                self.overruns = min(self.overruns + 1, OVR_MAX)

    def finish(self, frame):
        prm = self.prm
        self.completed += 1
        bit_cycles = frame.div / 16
        # Each edge may be up to one cycle early against its ideal place (specification, "Bit
        # timing"), and so may the character's start edge that the receiver counts from.
        receiver = UartReceiver(prm.line_format, bit_cycles,
                                tolerance_cycles=max(1.0, bit_cycles / 4))
        # The line is idle in the start cycle (the model comparison shows it), then the frame.
        receiver.replay([(frame.start, 1)] + frame.line + [(frame.end, 1)], frame.end + 1)
        self.received.append((frame, receiver))
        if self.enabled:
            self.check(frame, receiver)

    def check(self, frame, receiver):
        prm = self.prm
        where = f"frame started in cycle {frame.start}"
        errors = receiver.all_errors()
        if errors:
            raise Mismatch(f"{where}: the receiver reports {errors[:5]}")
        try:
            counter, length, words = parse_frame(receiver.values(), prm.num_words)
        except FrameError as error:
            raise Mismatch(f"{where}: {error}") from error
        if counter != frame.counter & 0xFFFF:
            raise Mismatch(f"{where}: frame counter {counter}, {frame.counter} frames before")
        if length != prm.frame_len:
            raise Mismatch(f"{where}: length byte {length}, expected {prm.frame_len}")
        if words != frame.words:
            raise Mismatch(f"{where}: words {[hex(w) for w in words]}, driven "
                           f"{[hex(w) for w in frame.words]}")
        first = frame.start + 1
        for cycle, _ in frame.line[1:]:
            bit = round((cycle - first) * 16 / frame.div)
            if first + bit * frame.div // 16 != cycle:
                raise Mismatch(f"{where}: a line edge in cycle {cycle}, not at T0 + "
                               f"floor(n * {frame.div} / 16) for any n")
        busy_cycles = frame.end - frame.start - 1
        if busy_cycles != prm.frame_bits * frame.div // 16:
            raise Mismatch(f"{where}: busy for {busy_cycles} cycles, "
                           f"{prm.frame_bits * frame.div // 16} expected")
        lengths = receiver.bit_lengths()
        short, long_ = frame.div // 16, frame.div // 16 + (frame.div % 16 != 0)
        if not set(lengths) <= {short, long_}:
            raise Mismatch(f"{where}: bit lengths {sorted(set(lengths))}, "
                           f"{short} or {long_} allowed")
        self.bit_lengths.extend(lengths)
        self.frames.append((frame, counter, words, receiver))


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.prm = Params.from_dict(build_params())
        self.model = HkUartModel(self.prm)
        self.rng = random.Random(seed)
        self.cycle = 0
        self.rst_n = 0
        self.reset_pending = False
        self.hk = [0] * self.prm.num_hk
        self.period = 0
        self.baud_div = MIN_BAUD_DIV
        self.pulse_source = None        # iterator of pulse masks, one per cycle
        self.random_in_reset = False    # random inputs while rst_n is low
        # Also compare every register with the model's state in every cycle (the
        # specification's state tables and TMR layout), not only the outputs.
        self.compare_state = False
        self.trigger_source = None      # function of the cycle: trigger level
        self.triggers = set()           # cycles with trigger high
        self.upsets = {}                # cycle -> {(register, replica): mask}
        self.data_upsets = {}           # cycle -> [(name, index, bit)]
        self.forced = []                # (path, value) written with the next cycle's upsets
        self.shadow = None
        self.compared = 0
        self.skipped = 0
        self.scoreboard = Scoreboard(self.prm)
        self.monitor = None
        self.driven = {}                # the value last written to each input
        self.last_got = {}              # the outputs of the last cycle stepped
        self.in_handles = {name: getattr(dut, name) for name in (
            "rst_n", "hk_in", "pulse_in", "trigger", "period", "baud_div")}
        self.out_handles = {name: getattr(dut, name) for name in OUTPUTS}
        self.tmr_handles = {}
        self.data_handles = {}

    # ------------------------------------------------------------------ control
    async def start(self, reset_cycles=3):
        """A real falling edge of rst_n with the clock running, outputs compared from the first
        cycle in reset on."""
        self.in_handles["rst_n"].value = 1
        await Timer(1, "ns")
        self.in_handles["rst_n"].value = 0
        self.rst_n = 0
        self.drive_quiet()
        self.driven["rst_n"] = 0
        await start_clock(self.dut)
        self.monitor = EdgeMonitor(self.dut)
        await self.reset(reset_cycles)

    def drive_quiet(self):
        for name in ("pulse_in", "trigger", "period", "hk_in"):
            self.in_handles[name].value = 0
        self.in_handles["baud_div"].value = self.baud_div
        self.driven = {"pulse_in": 0, "trigger": 0, "period": 0, "baud_div": self.baud_div,
                       "hk_in": (0,) * self.prm.num_hk}

    async def reset(self, cycles):
        """rst_n low for cycles cycles from the next rising edge, then released."""
        self.rst_n = 0
        for _ in range(cycles):
            await self.step()
        self.rst_n = 1

    def reset_after_sample(self):
        """rst_n falls in the second half of the next cycle, after its outputs were compared;
        it stays low until the next reset() releases it."""
        self.reset_pending = True

    def tmr_handle(self, reg):
        if reg not in self.tmr_handles:
            handle = handle_at(self.dut, TMR_PATHS[reg] + ".replica_q")
            width = self.prm.reg_width(reg)
            assert len(handle) == width * self.prm.num_rep, \
                f"{TMR_PATHS[reg]}: {len(handle)} replica bits, the specification gives " \
                f"{self.prm.num_rep} x {width}"
            self.tmr_handles[reg] = handle
        return self.tmr_handles[reg]

    def data_handle(self, name):
        if name not in self.data_handles:
            self.data_handles[name] = handle_at(self.dut, DATA_PATHS[name])
        return self.data_handles[name]

    def upset_at(self, cycle, reg, replica, bit):
        """Flip one bit of one replica of a TMR register for the given cycle."""
        masks = self.upsets.setdefault(cycle, {})
        masks[(reg, replica)] = masks.get((reg, replica), 0) ^ (1 << bit)

    def upset_next(self, reg, replica, bit):
        self.upset_at(self.cycle + 1, reg, replica, bit)

    def data_upset_at(self, cycle, name, index, bit):
        self.data_upsets.setdefault(cycle, []).append((name, index, bit))

    async def set_frame_counter(self, value):
        """Writes the frame counter in every replica between frames (a forced state, not an
        upset), in the model, the scoreboard and the framer checker's last-cycle copy."""
        assert not self.model.busy
        flip = self.model.fcnt ^ value
        for replica in range(self.prm.num_rep):
            for bit in range(16):
                if flip >> bit & 1:
                    self.upset_next("fcnt", replica, bit)
        self.forced.append(("u_framer.u_hk_framer_chk.fcnt_prev_q", value))
        await self.step()
        self.scoreboard.completed = value

    def start_shadow(self):
        """From now on, also run a copy of the model that sees no upset, and require uart_tx and
        busy to equal that copy's: what a single-replica upset may not change."""
        self.shadow = copy.deepcopy(self.model)

    # ------------------------------------------------------------------ one cycle
    def next_inputs(self):
        cycle = self.cycle
        if not self.rst_n:
            pulses, trigger = 0, 0
            if self.random_in_reset:
                # Reset holds everything whatever the inputs do.
                pulses = self.rng.getrandbits(self.prm.num_pulse)
                trigger = self.rng.getrandbits(1)
                return Inputs(rst_n=0, hk_in=tuple(self.rng.getrandbits(16)
                                                   for _ in range(self.prm.num_hk)),
                              pulse_in=pulses, trigger=trigger,
                              period=self.rng.getrandbits(self.prm.period_w),
                              baud_div=self.rng.getrandbits(20))
        else:
            pulses = next(self.pulse_source) if self.pulse_source is not None else 0
            trigger = int(cycle in self.triggers or (
                self.trigger_source is not None and bool(self.trigger_source(cycle))))
        return Inputs(rst_n=self.rst_n, hk_in=tuple(self.hk), pulse_in=pulses, trigger=trigger,
                      period=self.period, baud_div=self.baud_div)

    def drive(self, inputs):
        """Writes the inputs that changed since the last cycle (a write costs as much as a
        simulated cycle)."""
        values = {"rst_n": inputs.rst_n, "hk_in": inputs.hk_in, "pulse_in": inputs.pulse_in,
                  "trigger": inputs.trigger, "period": inputs.period,
                  "baud_div": inputs.baud_div}
        for name, value in values.items():
            if self.driven.get(name) != value:
                self.driven[name] = value
                if name == "hk_in":
                    value = sum(word << (16 * index) for index, word in enumerate(value))
                self.in_handles[name].value = value

    async def step(self):
        """One cycle. Inputs of a cycle only meet clock edges, and no output depends on them
        combinationally, so they may be written at the cycle's falling edge, after its outputs
        were sampled; a cycle that changes rst_n (asynchronous) or carries an upset writes them
        just after its rising edge instead."""
        dut = self.dut
        self.cycle += 1
        inputs = self.next_inputs()
        upsets = self.upsets.pop(self.cycle, {})
        data_upsets = self.data_upsets.pop(self.cycle, [])
        forced, self.forced = self.forced, []
        if not self.rst_n:
            upsets, data_upsets = {}, []    # reset holds every register: an upset is dropped
        landed = []
        early = bool(upsets or data_upsets or forced) or inputs.rst_n != self.driven.get("rst_n")
        if early:
            await RisingEdge(dut.clk)
            self.drive(inputs)
            if upsets or data_upsets or forced:
                await ReadWrite()
                landed = self.deposit(upsets, data_upsets, forced)
        await FallingEdge(dut.clk)
        for handle, value in landed:
            assert int(handle.value) == value, f"upset of {handle._path} did not land"
        got = {name: int(handle.value) for name, handle in self.out_handles.items()}
        if not early:
            self.drive(inputs)
        if self.compare_state and inputs.rst_n:
            # (In reset the registers hold their reset values at once, which the outputs show.)
            self.compare_registers(bool(upsets))
        expected = self.model.cycle(inputs, reset_after_sample=self.reset_pending).as_dict()
        self.compare(got, expected, inputs)
        if self.shadow is not None:
            shadow = self.shadow.cycle(inputs, reset_after_sample=self.reset_pending).as_dict()
            wrong = [f"{name} {got[name]}, without the upset {shadow[name]}"
                     for name in ("uart_tx", "busy") if got[name] != shadow[name]]
            if wrong:
                raise Mismatch(f"cycle {self.cycle}: an upset changed an output: "
                               + "; ".join(wrong))
        self.score(inputs, got)
        self.last_got = got
        if self.reset_pending:
            # Asynchronous assertion between the sample point and the next edge.
            self.reset_pending = False
            await Timer(CLOCK_PERIOD_NS // 4, "ns")
            self.in_handles["rst_n"].value = 0
            self.driven["rst_n"] = 0
            self.rst_n = 0
            self.scoreboard.reset()
        return got

    def compare_registers(self, upset_now):
        """Every TMR register's replicas against the model's state of this cycle (their
        majority in a cycle with a replica upset, all of them otherwise), and every data
        register."""
        prm, model = self.prm, self.model
        for reg in TMR_PATHS:
            width = prm.reg_width(reg)
            value = int(self.tmr_handle(reg).value)
            replicas = [(value >> (replica * width)) & ((1 << width) - 1)
                        for replica in range(prm.num_rep)]
            voted = replicas[0] if prm.num_rep == 1 else majority(*replicas)
            want = model.packed(reg)
            if voted != want or (not upset_now and set(replicas) != {want}):
                raise Mismatch(f"cycle {self.cycle}: {TMR_PATHS[reg]} replicas "
                               f"{[hex(r) for r in replicas]}, the model's state {want:#x}")
        words = {DATA_SNAPSHOT: (model.snapshot, 16), DATA_COUNT: (model.count, prm.cnt_w),
                 DATA_SAMPLE: (model.sample, prm.cnt_w), DATA_OVR_COUNT: ([model.ovr_count], 16),
                 DATA_OVR_SAMPLE: ([model.ovr_sample], 16), DATA_CRC: ([model.crc], 16)}
        for name, (values, width) in words.items():
            want = sum(word << (width * index) for index, word in enumerate(values))
            got = int(self.data_handle(name).value)
            if got != want:
                raise Mismatch(f"cycle {self.cycle}: {DATA_PATHS[name]} {got:#x}, the model's "
                               f"{want:#x}")

    def deposit(self, upsets, data_upsets, forced):
        """Writes this cycle's upsets and forced values; returns (handle, value) of each."""
        landed = []
        for path, value in forced:
            try:
                handle_at(self.dut, path).value = value
            except AttributeError:
                pass                    # a build without the checkers
        flips = {}
        for (reg, replica), mask in upsets.items():
            width = self.prm.reg_width(reg)
            flips[reg] = flips.get(reg, 0) ^ (mask << (replica * width))
        for reg, mask in flips.items():
            handle = self.tmr_handle(reg)
            value = int(handle.value) ^ mask
            handle.value = value
            landed.append((handle, value))
        self.model.upset(upsets)
        # One write per register: several upsets of one register in a cycle add up.
        data_flips = {}
        for name, index, bit in data_upsets:
            width = {"count": self.prm.cnt_w, "sample": self.prm.cnt_w, "tmr_err": 1}.get(name, 16)
            data_flips[name] = data_flips.get(name, 0) ^ (1 << (index * width + bit))
            self.model.flip_data(name, index, bit)
        for name, mask in data_flips.items():
            handle = self.data_handle(name)
            value = int(handle.value) ^ mask
            handle.value = value
            landed.append((handle, value))
        return landed

    def score(self, inputs, got):
        self.scoreboard.observe(self.cycle, inputs, got)

    def compare(self, got, expected, inputs):
        self.compared += 1
        wrong = [name for name in OUTPUTS if got[name] != expected[name]]
        if wrong:
            details = "; ".join(f"{name} {got[name]} expected {expected[name]}"
                                for name in wrong)
            raise Mismatch(f"cycle {self.cycle} (rst_n {inputs.rst_n}, trigger "
                           f"{inputs.trigger}): {details}")

    # ------------------------------------------------------------------ running
    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def quiet_inputs(self):
        return (self.period == 0 and self.pulse_source is None
                and self.trigger_source is None and not self.upsets
                and not self.data_upsets)

    async def skip_quiet(self, limit):
        """Skips up to limit cycles of a quiet stretch (see the module's docstring); returns how
        many it skipped (0 if the stretch is too short or the inputs are not quiet)."""
        if not self.quiet_inputs() or any(self.cycle < c <= self.cycle + limit
                                          for c in self.triggers):
            return 0
        last = self.driven
        if last.get("trigger") or last.get("pulse_in") or last.get("period"):
            return 0
        cycles = min(self.model.quiet_cycles(), limit)
        if cycles < SKIP_MIN:
            return 0
        before = self.model.outputs().as_dict()
        if self.shadow is not None:
            self.shadow.skip(cycles)
        self.model.skip(cycles)
        changes = self.monitor.snapshot()
        # From this falling edge to the middle of the last skipped cycle, then its falling edge.
        await Timer(cycles * CLOCK_PERIOD_NS - CLOCK_PERIOD_NS // 4, "ns")
        await FallingEdge(self.dut.clk)
        self.cycle += cycles
        self.skipped += cycles
        got = {name: int(handle.value) for name, handle in self.out_handles.items()}
        # An output may change once, at the stretch's first edge, from the last cycle stepped.
        allowed = {name: changes[name] + int(before[name] != self.last_got.get(name))
                   for name in OUTPUTS}
        self.last_got = got
        # The scoreboard sees the stretch's first cycle, which holds every change; the others
        # repeat it with nothing to tally.
        self.scoreboard.observe(self.cycle - cycles + 1, self.next_inputs(), got)
        if got != before or self.monitor.snapshot() != allowed:
            raise Mismatch(f"cycles {self.cycle - cycles + 1} to {self.cycle}: outputs changed "
                           f"in a stretch the model holds constant ({before}, now {got}; "
                           f"changes {changes} -> {self.monitor.snapshot()}, last "
                           f"{self.monitor.last_change}, now {get_sim_time('ns')})")
        return cycles

    async def run_fast(self, cycles):
        """cycles cycles, quiet stretches skipped."""
        end = self.cycle + cycles
        while self.cycle < end:
            if not await self.skip_quiet(end - self.cycle):
                await self.step()

    async def run_until_idle(self, limit=10_000_000, fast=True):
        """Until busy has fallen (the first cycle with busy low after a frame)."""
        end = self.cycle + limit
        while self.model.busy:
            assert self.cycle < end, "frame did not end"
            if not (fast and await self.skip_quiet(end - self.cycle)):
                await self.step()
        await self.step()

    async def frame(self, fast=True):
        """A trigger in the next cycle, then the frame to its end."""
        self.triggers.add(self.cycle + 1)
        await self.step()
        assert self.model.busy, "the trigger started no frame"
        await self.run_until_idle(fast=fast)
        return self.scoreboard.frames[-1] if self.scoreboard.frames else None
