"""The hk_uart model against the specification's own figures and rules: the frame at the
defaults, the start timing diagram at D = 40, the frame end and a back-to-back start, the bit
timing formula and its one-cycle jitter, the divisor table, the period counter's ticks,
overruns, pulses counted once, the safe states, reset and the TMR rules. The line is decoded
by the receiver model and the CRC checked with binascii.crc_hqx."""

import random

import pytest

from hk_uart.hk_frame import crc16, parse_frame, split_frames
from hk_uart.hk_model import (FR_SEND, MIN_BAUD_DIV, REG_BAUD, REG_FCNT, REG_PERIOD,
                              REG_STATE, REG_TX, HkUartModel, Inputs, Params)
from hk_uart.uart_rx import UartReceiver

CLOCK_HZ = 50_000_000


class Run:
    """The model driven cycle by cycle from cycle 0 (the first with rst_n high), after one
    reset cycle; keeps every cycle's outputs and events, and the line's changes."""

    def __init__(self, prm=Params(), baud_div=40, period=0, hk_words=None):
        self.prm = prm
        self.model = HkUartModel(prm)
        self.baud_div = baud_div
        self.period = period
        self.hk = list(hk_words) if hk_words else [0x1000 + n for n in range(prm.num_hk)]
        self.outputs = []
        self.events = []
        self.now = 0
        self.changes = []               # (cycle, uart_tx) at every change of the line
        self.bit_ends = []
        self.busy_cycles = 0
        self.model.cycle(Inputs(rst_n=0, hk_in=tuple(self.hk)))

    @property
    def cycle(self):
        return self.now

    def record(self, out, events):
        if not self.changes or self.changes[-1][1] != out.uart_tx:
            self.changes.append((self.now, out.uart_tx))
        if events.bit_end:
            self.bit_ends.append(self.now)
        self.busy_cycles += out.busy
        self.now += 1

    def step(self, trigger=0, pulse_in=0, rst_n=1, **changes):
        for name, value in changes.items():
            setattr(self, name, value)
        inputs = Inputs(rst_n=rst_n, hk_in=tuple(self.hk), pulse_in=pulse_in, trigger=trigger,
                        period=self.period, baud_div=self.baud_div)
        out = self.model.cycle(inputs)
        self.outputs.append(out)
        self.events.append(self.model.last)
        self.record(out, self.model.last)
        return out

    def run(self, cycles, **kwargs):
        for _ in range(cycles):
            self.step(**kwargs)

    def run_until_idle(self, **kwargs):
        self.step(**kwargs)
        while self.model.busy:
            self.step(**kwargs)

    def run_until_idle_fast(self):
        """As run_until_idle with no input changes, skipping the quiet cycles of each bit; keeps
        only the line's changes, the bit ends and the busy count."""
        while True:
            quiet = self.model.quiet_cycles()
            if quiet:
                out = self.model.outputs()
                self.model.skip(quiet)
                self.busy_cycles += out.busy * quiet
                self.now += quiet
            inputs = Inputs(hk_in=tuple(self.hk), period=self.period, baud_div=self.baud_div)
            out = self.model.cycle(inputs)
            self.record(out, self.model.last)
            if not self.model.busy:
                return

    def line(self):
        return [out.uart_tx for out in self.outputs]

    def busy(self):
        return [out.busy for out in self.outputs]

    def receive(self, bit_cycles):
        receiver = UartReceiver(self.prm.line_format, bit_cycles)
        receiver.replay(self.changes, self.now)
        return receiver


def test_frame_at_defaults():
    """41 bytes: EB 90, counter 0, length 34, the words, the CRC of bytes 2 to 38."""
    run = Run(baud_div=32)
    run.step(trigger=1)
    run.run_until_idle()
    receiver = run.receive(2)
    assert receiver.all_errors() == []
    data = receiver.values()
    assert len(data) == 41 and data[:5] == [0xEB, 0x90, 0, 0, 34]
    counter, length, words = parse_frame(data, 17)
    assert (counter, length) == (0, 34)
    assert words == run.hk + [0] * 9
    assert (data[-2] << 8) | data[-1] == crc16(data[2:-2])


def test_start_timing_diagram():
    """The specification's diagram: trigger in S, busy from S+1, start bit S+1..S+2, d0 = 1
    in S+3..S+5, d1 = 1 in S+6..S+7, d2 = 0 in S+8..S+10."""
    run = Run(baud_div=40)
    run.run(3)
    start = run.cycle
    run.step(trigger=1)
    run.run(12)
    line, busy = run.line(), run.busy()
    assert busy[start] == 0 and all(busy[start + 1:start + 13])
    assert line[start] == 1
    expected = [0, 0, 1, 1, 1, 1, 1, 0, 0, 0, 1]
    assert line[start + 1:start + 12] == expected


@pytest.mark.parametrize("div", [32, 33, 40, 47, 6944, 13_889, 83_333, 0xFFFFF])
def test_bit_timing_formula(div):
    """Bit n occupies T0 + floor(n D / 16) to T0 + floor((n + 1) D / 16) - 1; busy high from
    S+1 to E-1 with E = S + 1 + floor(FRAME_BITS D / 16). Checked through the bit ends the model
    reports on a one-word frame, stepped cycle by cycle at small divisors and with the quiet
    cycles skipped at large ones (which test_skip_equals_stepping shows to be the same)."""
    prm = Params(num_hk=1, num_pulse=1)
    run = Run(prm, baud_div=div)
    start = run.cycle
    run.step(trigger=1)
    if div < 1000:
        run.run_until_idle()
    else:
        run.run_until_idle_fast()
    first = start + 1
    assert run.bit_ends == [first + (n + 1) * div // 16 - 1 for n in range(prm.frame_bits)]
    end = start + 1 + prm.frame_bits * div // 16
    assert run.now == end and run.busy_cycles == prm.frame_cycles(div) == end - first
    out = run.step()
    assert out.busy == 0 and out.uart_tx == 1
    lengths = {b - a for a, b in zip([first - 1] + run.bit_ends, run.bit_ends)}
    assert lengths <= {div // 16, div // 16 + 1}
    if div % 16 == 0:
        assert lengths == {div // 16}


def test_divisor_below_minimum():
    """A divisor below 32 runs at two cycles per bit."""
    prm = Params(num_hk=1, num_pulse=1)
    for div in (0, 1, MIN_BAUD_DIV - 1):
        run = Run(prm, baud_div=div)
        run.step(trigger=1)
        run.run_until_idle()
        assert run.busy_cycles == prm.frame_bits * 2


@pytest.mark.parametrize("baud", [9_600, 57_600, 115_200, 230_400])
def test_divisor_table(baud):
    """The specification's divisors: the line decodes at the nominal rate, measured within
    0.5 % of nominal over the frame, every bit within one cycle of jitter."""
    div = round(16 * CLOCK_HZ / baud)
    assert div == {9_600: 83_333, 57_600: 13_889, 115_200: 6944, 230_400: 3472}[baud]
    prm = Params(num_hk=1, num_pulse=1)
    run = Run(prm, baud_div=div, hk_words=[0x5555])
    run.step(trigger=1)
    run.run_until_idle_fast()
    run.step()
    receiver = run.receive(CLOCK_HZ / baud)
    assert receiver.all_errors() == []
    nominal = CLOCK_HZ / baud
    assert abs(receiver.measured_bit_cycles() / nominal - 1) < 0.005
    lengths = receiver.bit_lengths()
    assert max(lengths) - min(lengths) <= 1 and min(lengths) == div // 16


def test_derived_figures():
    """The specification's table of derived figures at the defaults, and the frame time at
    115,200 baud."""
    prm = Params()
    assert (prm.num_words, prm.frame_len, prm.num_bytes, prm.last_byte) == (17, 34, 41, 40)
    assert (prm.char_bits, prm.frame_bits, prm.byte_idx_w, prm.shift_w) == (10, 410, 6, 9)
    assert (prm.reg_width(REG_STATE), prm.reg_width(REG_TX), prm.reg_width(REG_BAUD)) == \
        (8, 13, 40)
    assert prm.frame_cycles(6944) == 177_940


def test_back_to_back_and_overrun_at_end():
    """A request in E-1 is an overrun, one in E is accepted, the next start bit is in E+1."""
    prm = Params(num_hk=1, num_pulse=1)
    run = Run(prm, baud_div=32)
    run.step(trigger=1)
    end = 1 + prm.frame_cycles(32)
    run.run(end - 2)
    assert run.model.busy
    run.step(trigger=1)                     # E-1
    assert run.events[-1].overrun and run.model.ovr_count == 1
    run.step(trigger=1)                     # E
    assert run.outputs[-1].busy == 0 and run.events[-1].start
    assert run.model.ovr_sample == 1 and run.model.ovr_count == 0
    out = run.step()                        # E+1
    assert out.busy == 1 and out.uart_tx == 0
    run.run_until_idle()
    frames = split_frames(run.receive(2).values(), prm.num_words)
    assert [(counter, words[-1]) for counter, _, words in frames] == [(0, 0), (1, 1)]


def test_period_ticks():
    """Ticks in cycles P-1, 2P-1, ...; period 0 never; a smaller P takes effect at once."""
    run = Run(Params(num_hk=1, num_pulse=1), baud_div=32, period=5)
    run.run(20)
    assert [c for c, ev in enumerate(run.events) if ev.request] == [4, 9, 14, 19]
    run.period = 0
    run.run(10)
    assert not any(ev.request for ev in run.events[-10:])
    run.period = 100
    run.run(50)
    run.period = 3
    run.step()
    assert run.events[-1].request        # count 49 >= 3 - 1: ticks at once


def test_trigger_and_period_in_one_cycle_is_one_request():
    run = Run(Params(num_hk=1, num_pulse=1), baud_div=32, period=4)
    run.run(3)
    run.step(trigger=1)                     # cycle 3: the period ticks as well
    assert run.events[-1].start and run.model.ovr_count == 0
    run.run(30)
    assert run.model.ovr_count == sum(ev.overrun for ev in run.events)
    assert run.model.ovr_count > 0


def test_overrun_saturates():
    prm = Params(num_hk=1, num_pulse=1)
    run = Run(prm, baud_div=0xFFFF0)
    run.step(trigger=1)
    run.run(0x10005, trigger=1)
    assert run.model.ovr_count == 0xFFFF


def test_pulses_counted_once_random():
    """Random pulses and starts: every pulse is in exactly one frame's count or in the counter,
    counting a pulse in a start cycle in the next frame, while the counter never saturated."""
    prm = Params(num_hk=2, num_pulse=3, cnt_w=10)
    rng = random.Random(3)
    run = Run(prm, baud_div=32, period=0)
    sent = [0] * prm.num_pulse
    total = [0] * prm.num_pulse
    saturated = [False] * prm.num_pulse
    for _ in range(20_000):
        mask = sum(1 << index for index in range(prm.num_pulse) if rng.random() < 0.1)
        trigger = int(rng.random() < 0.01)
        was_start = not run.model.busy and trigger
        counts = list(run.model.count)
        run.step(trigger=trigger, pulse_in=mask)
        for index in range(prm.num_pulse):
            if was_start:
                sent[index] += counts[index]
            total[index] += (mask >> index) & 1
            saturated[index] |= run.model.count[index] == prm.cnt_max
            if not saturated[index]:
                assert total[index] == sent[index] + run.model.count[index]
    assert min(sent) > 100 and not any(saturated)


def test_pulse_in_start_cycle_and_saturation():
    prm = Params(num_hk=1, num_pulse=2, cnt_w=3)
    run = Run(prm, baud_div=32)
    run.run(10, pulse_in=0b01)
    assert run.model.count == [7, 0]
    run.step(trigger=1, pulse_in=0b11)
    assert run.model.sample == [7, 0] and run.model.count == [1, 1]
    run.run_until_idle()
    frames = split_frames(run.receive(2).values(), prm.num_words)
    assert frames[0][2] == run.hk + [7, 0, 0]


def test_divisor_change_mid_frame():
    prm = Params(num_hk=1, num_pulse=1)
    run = Run(prm, baud_div=32)
    run.step(trigger=1)
    run.run(100, baud_div=48)
    run.run_until_idle()
    assert run.busy_cycles == prm.frame_bits * 2
    run.step(trigger=1)
    run.run_until_idle()
    assert run.busy_cycles == prm.frame_bits * (2 + 3)


def test_reset_mid_frame():
    prm = Params(num_hk=1, num_pulse=1)
    run = Run(prm, baud_div=32)
    run.step(trigger=1)
    run.run(37)
    out = run.step(rst_n=0)
    assert (out.uart_tx, out.busy, out.tmr_err) == (1, 0, 0)
    run.run(200)
    assert set(run.line()[-200:]) == {1} and set(run.busy()[-200:]) == {0}
    run.step(trigger=1)
    run.run_until_idle()
    counter, _, _ = split_frames(run.receive(2).values()[-prm.num_bytes:], prm.num_words)[0]
    assert counter == 0, "the frame cut short by reset stepped the frame counter"


def test_frame_counter_and_parity_builds():
    for parity in (0, 1, 2):
        for stop in (1, 2):
            prm = Params(num_hk=1, num_pulse=1, parity=parity, stop_bits=stop)
            run = Run(prm, baud_div=40)
            for _ in range(3):
                run.step(trigger=1)
                run.run_until_idle()
            receiver = run.receive(2.5)
            assert receiver.all_errors() == []
            frames = split_frames(receiver.values(), prm.num_words)
            assert [counter for counter, _, _ in frames] == [0, 1, 2]


def test_single_replica_upset_changes_nothing():
    """One replica of any bit of any TMR register flipped in any cycle: same outputs, tmr_err
    one cycle later."""
    prm = Params(num_hk=1, num_pulse=1)
    rng = random.Random(9)
    reference = Run(prm, baud_div=40, period=200)
    upset = Run(prm, baud_div=40, period=200)
    regs = [REG_PERIOD, REG_STATE, REG_FCNT, REG_BAUD, REG_TX]
    flagged = 0
    for cycle in range(3000):
        if cycle % 3 == 0:
            reg = rng.choice(regs)
            upset.model.upset({(reg, rng.randrange(3)): 1 << rng.randrange(prm.reg_width(reg))})
        pulses = rng.getrandbits(1)
        a = reference.step(pulse_in=pulses)
        b = upset.step(pulse_in=pulses)
        assert (a.uart_tx, a.busy) == (b.uart_tx, b.busy)
        assert b.tmr_err == (cycle % 3 == 1)
        flagged += b.tmr_err
    assert flagged == 1000


def test_double_replica_upset_and_illegal_state():
    """Two replicas of the framer mode's top bit flipped mid-frame: an illegal mode, busy low at
    once, the line high from the next cycle, IDLE after, the frame counter unchanged."""
    prm = Params(num_hk=1, num_pulse=1)
    run = Run(prm, baud_div=32)
    run.step(trigger=1)
    run.run(50)
    top = 1 << (prm.reg_width(REG_STATE) - 1)
    run.model.upset({(REG_STATE, 0): top, (REG_STATE, 1): top})
    assert run.model.illegal_state and run.model.busy == 0
    out = run.step()
    assert out.busy == 0 and run.events[-1].illegal_state
    out = run.step()
    assert (out.uart_tx, out.busy, out.tmr_err) == (1, 0, 1)
    assert run.model.mode == 0 and run.model.fcnt == 0
    # An illegal byte index in FR_SEND acts the same.
    run.step(trigger=1)
    ones = (1 << prm.byte_idx_w) - 1
    run.model.upset({(REG_STATE, 0): ones, (REG_STATE, 1): ones, (REG_STATE, 2): ones})
    assert run.model.mode == FR_SEND and run.model.busy == 0
    run.step(trigger=1)
    assert run.events[-1].start


def test_illegal_bit_idx_ends_the_character():
    prm = Params(num_hk=1, num_pulse=1)
    run = Run(prm, baud_div=32)
    run.step(trigger=1)
    run.run(3)
    run.model.upset({(REG_TX, r): 0xF for r in range(3)})        # bit_idx 15
    run.run(2)
    assert run.events[-2].char_end or run.events[-1].char_end
    assert run.model.byte_idx == 1


def test_skip_equals_stepping():
    prm = Params(num_hk=1, num_pulse=1)
    stepped, skipped = Run(prm, baud_div=1000), Run(prm, baud_div=1000)
    for run in (stepped, skipped):
        run.step(trigger=1)
    while stepped.model.busy:
        quiet = skipped.model.quiet_cycles()
        skipped.model.skip(quiet)
        for _ in range(quiet):
            stepped.step()
        assert stepped.model.outputs() == skipped.model.outputs()
        assert vars(stepped.model) | {"last": None} == vars(skipped.model) | {"last": None}
        stepped.step()
        skipped.step()
