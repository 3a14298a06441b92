"""Cycle model of hk_uart, written from its specification: start requests and overruns, the
period counter, the snapshot and pulse counters, the framer's states and frame layout, the CRC
(binascii.crc_hqx, one byte per load), the fractional bit clock and the transmitter's steps,
reset, the safe states and the TMR registers with voter refresh.

Cycle c's outputs come from the state at its start; cycle c's inputs make the state of c+1. The
state of every TMR register is kept packed as the design holds one replica (the specification's
TMR table), so that a bench can flip the same bit in both."""

import binascii
from dataclasses import dataclass

from hk_uart.hk_frame import SYNC
from hk_uart.uart_rx import LineFormat

WORD_W = 16
WORD_MASK = 0xFFFF
OVR_MAX = 0xFFFF
FCNT_MASK = 0xFFFF
CRC_INIT = 0xFFFF
DIV_W = 20
DIV_FRAC_W = 4
DIV_INT_W = 16
MIN_BAUD_DIV = 32
BIT_LEFT_W = 16
FRAC_MASK = 0xF
BIT_IDX_W = 4
MODE_W = 2
FR_IDLE = 0b00
FR_SEND = 0b11
PARITY_NAMES = {0: "none", 1: "even", 2: "odd"}
NUM_REP_TMR = 3

# TMR registers (the specification's TMR table) and their instance paths below the top.
REG_PERIOD = "period"
REG_STATE = "state"
REG_FCNT = "fcnt"
REG_BAUD = "baud"
REG_TX = "tx"
TMR_PATHS = {REG_PERIOD: "u_start.u_period_tmr", REG_STATE: "u_framer.u_state_tmr",
             REG_FCNT: "u_framer.u_fcnt_tmr", REG_BAUD: "u_baud.u_baud_tmr",
             REG_TX: "u_tx.u_tx_tmr"}

# Unprotected data registers (the specification's upset table).
DATA_SNAPSHOT = "snapshot"
DATA_COUNT = "count"
DATA_SAMPLE = "sample"
DATA_OVR_COUNT = "ovr_count"
DATA_OVR_SAMPLE = "ovr_sample"
DATA_CRC = "crc"
DATA_TMR_ERR = "tmr_err"
DATA_PATHS = {DATA_SNAPSHOT: "u_snapshot.snap_q", DATA_COUNT: "u_pulse_cnt.count_q",
              DATA_SAMPLE: "u_pulse_cnt.sample_q", DATA_OVR_COUNT: "u_start.ovr_count_q",
              DATA_OVR_SAMPLE: "u_start.ovr_sample_q", DATA_CRC: "u_crc.crc_q",
              DATA_TMR_ERR: "u_framer.tmr_err_q"}


def majority(first, second, third):
    return (first & second) | (first & third) | (second & third)


@dataclass(frozen=True)
class Params:
    num_hk: int = 8
    num_pulse: int = 8
    cnt_w: int = 16
    period_w: int = 32
    parity: int = 0
    stop_bits: int = 1
    tmr_ctrl: int = 1

    @classmethod
    def from_dict(cls, values):
        """From the HDL parameter names, as passed to the build."""
        names = {"NUM_HK": "num_hk", "NUM_PULSE": "num_pulse", "CNT_W": "cnt_w",
                 "PERIOD_W": "period_w", "PARITY": "parity", "STOP_BITS": "stop_bits",
                 "TMR_CTRL": "tmr_ctrl"}
        return cls(**{names[name]: int(value) for name, value in values.items()})

    @property
    def num_rep(self):
        return NUM_REP_TMR if self.tmr_ctrl else 1

    @property
    def num_words(self):
        return self.num_hk + self.num_pulse + 1

    @property
    def frame_len(self):
        return 2 * self.num_words

    @property
    def num_bytes(self):
        return self.frame_len + 7

    @property
    def last_byte(self):
        return self.num_bytes - 1

    @property
    def char_bits(self):
        return 1 + 8 + (self.parity != 0) + self.stop_bits

    @property
    def shift_w(self):
        """The transmitter's shift register: start, data and parity bits."""
        return 1 + 8 + (self.parity != 0)

    @property
    def byte_idx_w(self):
        """clog2(NUM_BYTES): just enough for LAST_BYTE."""
        return (self.num_bytes - 1).bit_length()

    @property
    def frame_bits(self):
        return self.num_bytes * self.char_bits

    @property
    def cnt_max(self):
        return (1 << self.cnt_w) - 1

    @property
    def period_mask(self):
        return (1 << self.period_w) - 1

    @property
    def line_format(self):
        return LineFormat(PARITY_NAMES[self.parity], self.stop_bits)

    def reg_width(self, reg):
        """Bits per replica of a TMR register (the specification's TMR table)."""
        return {REG_PERIOD: self.period_w, REG_STATE: MODE_W + self.byte_idx_w, REG_FCNT: 16,
                REG_BAUD: DIV_W + BIT_LEFT_W + DIV_FRAC_W,
                REG_TX: self.shift_w + BIT_IDX_W}[reg]

    def character(self, value):
        """The transmitter's load value of one byte: {parity, data, 0}; the ones shifted in
        behind them are the stop bits."""
        bits = self.line_format.levels(value)[:self.shift_w]
        return sum(bit << index for index, bit in enumerate(bits))

    def frame_cycles(self, div):
        """Cycles busy is high for a frame at latched divisor div."""
        return self.frame_bits * max(div, MIN_BAUD_DIV) // 16


def effective_div(baud_div):
    return max(baud_div & ((1 << DIV_W) - 1), MIN_BAUD_DIV)


@dataclass
class Inputs:
    rst_n: int = 1
    hk_in: tuple = ()
    pulse_in: int = 0
    trigger: int = 0
    period: int = 0
    baud_div: int = MIN_BAUD_DIV


@dataclass
class Outputs:
    uart_tx: int
    busy: int
    tmr_err: int

    def as_dict(self):
        return {"uart_tx": self.uart_tx, "busy": self.busy, "tmr_err": self.tmr_err}


@dataclass
class Events:
    """What happened in one cycle, for the bench's scoreboard and coverage."""
    request: bool = False
    start: bool = False
    overrun: bool = False
    bit_end: bool = False
    char_end: bool = False
    load: bool = False
    frame_end: bool = False
    illegal_state: bool = False


class HkUartModel:
    def __init__(self, params):
        self.prm = params
        self.reset()
        self.last = Events()

    # ------------------------------------------------------------------ state
    def reset(self):
        prm = self.prm
        self.period_cnt = 0
        self.mode = FR_IDLE
        self.byte_idx = 0
        self.fcnt = 0
        self.div = 0
        self.bit_left = 0
        self.frac_acc = 0
        self.shift = (1 << prm.shift_w) - 1
        self.bit_idx = 0
        self.snapshot = [0] * prm.num_hk
        self.count = [0] * prm.num_pulse
        self.sample = [0] * prm.num_pulse
        self.ovr_count = 0
        self.ovr_sample = 0
        self.crc = CRC_INIT
        self.tmr_err = 0
        self.disagree = False           # some TMR register's replicas differ in this cycle

    @property
    def busy(self):
        return int(self.mode == FR_SEND and self.byte_idx <= self.prm.last_byte)

    @property
    def illegal_state(self):
        return self.mode != FR_IDLE and not self.busy

    def outputs(self):
        return Outputs(uart_tx=self.shift & 1, busy=self.busy, tmr_err=self.tmr_err)

    def words(self):
        """The frame's words as the sample registers hold them now."""
        return self.snapshot + self.sample + [self.ovr_sample]

    def byte(self, index):
        """Byte index of the frame as the framer's byte mux gives it from the current state."""
        prm = self.prm
        if index < len(SYNC):
            return SYNC[index]
        if index == 2:
            return self.fcnt >> 8
        if index == 3:
            return self.fcnt & 0xFF
        if index == 4:
            return prm.frame_len & 0xFF
        if index == prm.last_byte - 1:
            return self.crc >> 8
        if index == prm.last_byte:
            return self.crc & 0xFF
        word = self.words()[(index - 5) // 2]
        return word >> 8 if (index - 5) % 2 == 0 else word & 0xFF

    # ------------------------------------------------------------------ packed TMR values
    def packed(self, reg):
        if reg == REG_PERIOD:
            return self.period_cnt
        if reg == REG_STATE:
            return (self.mode << self.prm.byte_idx_w) | self.byte_idx
        if reg == REG_FCNT:
            return self.fcnt
        if reg == REG_BAUD:
            return (self.div << (BIT_LEFT_W + DIV_FRAC_W)) | (self.bit_left << DIV_FRAC_W) \
                | self.frac_acc
        if reg == REG_TX:
            return (self.shift << BIT_IDX_W) | self.bit_idx
        raise KeyError(reg)

    def unpack(self, reg, value):
        prm = self.prm
        if reg == REG_PERIOD:
            self.period_cnt = value & prm.period_mask
        elif reg == REG_STATE:
            self.mode = (value >> prm.byte_idx_w) & 3
            self.byte_idx = value & ((1 << prm.byte_idx_w) - 1)
        elif reg == REG_FCNT:
            self.fcnt = value & FCNT_MASK
        elif reg == REG_BAUD:
            self.div = value >> (BIT_LEFT_W + DIV_FRAC_W) & ((1 << DIV_W) - 1)
            self.bit_left = (value >> DIV_FRAC_W) & ((1 << BIT_LEFT_W) - 1)
            self.frac_acc = value & FRAC_MASK
        elif reg == REG_TX:
            self.shift = (value >> BIT_IDX_W) & ((1 << prm.shift_w) - 1)
            self.bit_idx = value & ((1 << BIT_IDX_W) - 1)
        else:
            raise KeyError(reg)

    def upset(self, replicas):
        """Flips bits of replicas in this cycle, before its outputs: replicas maps (register,
        replica) to a bit mask. The replicas hold the flipped values for this cycle, the voted
        value decides the outputs, and voter refresh loads every replica with the next value
        computed from the voted one, so that only the voted value carries on. With one replica
        (TMR_CTRL = 0) the flip is the register's new value. Returns whether any register's
        replicas now disagree."""
        num_rep = self.prm.num_rep
        masks = {}
        for (reg, replica), mask in replicas.items():
            assert 0 <= replica < num_rep
            masks.setdefault(reg, [0] * num_rep)[replica] ^= mask
        for reg, per_replica in masks.items():
            value = self.packed(reg)
            copies = [value ^ mask for mask in per_replica]
            if num_rep == 1:
                voted = copies[0]
            else:
                voted = majority(*copies)
                if len(set(copies)) > 1:
                    self.disagree = True
            self.unpack(reg, voted)
        return self.disagree

    def flip_data(self, name, index, bit):
        """An upset of an unprotected register (index: the word or counter, 0 for a scalar)."""
        if name == DATA_SNAPSHOT:
            self.snapshot[index] ^= 1 << bit
        elif name == DATA_COUNT:
            self.count[index] ^= 1 << bit
        elif name == DATA_SAMPLE:
            self.sample[index] ^= 1 << bit
        elif name == DATA_OVR_COUNT:
            self.ovr_count ^= 1 << bit
        elif name == DATA_OVR_SAMPLE:
            self.ovr_sample ^= 1 << bit
        elif name == DATA_CRC:
            self.crc ^= 1 << bit
        elif name == DATA_TMR_ERR:
            self.tmr_err ^= 1
        else:
            raise KeyError(name)

    # ------------------------------------------------------------------ one cycle
    def cycle(self, inputs, reset_after_sample=False):
        """Outputs of this cycle, then the state at its end."""
        if not inputs.rst_n:
            # The asynchronous reset: reset values at once, in this cycle already.
            self.reset()
            self.last = Events()
            return self.outputs()
        out = self.outputs()
        self.last = self.step(inputs)
        if reset_after_sample:
            self.reset()
        return out

    def step(self, inputs):
        prm = self.prm
        ev = Events()
        busy = self.busy
        ev.illegal_state = self.illegal_state

        # Period counter and start request.
        period = inputs.period & prm.period_mask
        if period == 0:
            tick, period_next = False, 0
        elif self.period_cnt >= period - 1:
            tick, period_next = True, 0
        else:
            tick, period_next = False, self.period_cnt + 1
        ev.request = bool(inputs.trigger) or tick
        ev.start = ev.request and not busy
        ev.overrun = ev.request and busy

        # Bit clock: the end of a bit, then the character's end.
        ev.bit_end = bool(busy) and self.bit_left == 0
        ev.char_end = ev.bit_end and self.bit_idx >= prm.char_bits - 1

        # Framer: the next state, the byte the transmitter loads, the CRC's input.
        load_byte = None
        crc_byte = None
        mode_next, idx_next, fcnt_next = self.mode, self.byte_idx, self.fcnt
        if ev.start:                                    # from IDLE or an illegal state
            mode_next, idx_next = FR_SEND, 0
            load_byte = 0
        elif not busy:
            mode_next, idx_next = FR_IDLE, 0
        elif ev.char_end and self.byte_idx < prm.last_byte:
            idx_next = self.byte_idx + 1
            load_byte = idx_next
            if 2 <= idx_next <= prm.last_byte - 2:
                crc_byte = idx_next
        elif ev.char_end:
            mode_next, idx_next = FR_IDLE, 0
            fcnt_next = (self.fcnt + 1) & FCNT_MASK
            ev.frame_end = True
        ev.load = load_byte is not None
        load_value = SYNC[0] if load_byte == 0 else (
            self.byte(load_byte) if ev.load else None)
        crc_next = self.crc
        if ev.start:
            crc_next = CRC_INIT
        elif crc_byte is not None:
            crc_next = binascii.crc_hqx(bytes([load_value]), self.crc)

        # Transmitter.
        all_ones = (1 << prm.shift_w) - 1
        top_one = 1 << (prm.shift_w - 1)
        if ev.load:
            shift_next, bit_idx_next = prm.character(load_value), 0
        elif not busy:
            shift_next, bit_idx_next = all_ones, 0
        elif ev.bit_end and self.bit_idx < prm.char_bits - 1:
            shift_next, bit_idx_next = (self.shift >> 1) | top_one, self.bit_idx + 1
        elif ev.bit_end:
            shift_next, bit_idx_next = (self.shift >> 1) | top_one, 0
        else:
            shift_next, bit_idx_next = self.shift, self.bit_idx

        # Bit counter and fraction; the divisor is latched in the start cycle.
        div_next, bit_left_next, frac_next = self.div, self.bit_left, self.frac_acc
        if ev.start:
            div_next = effective_div(inputs.baud_div)
            bit_left_next = (div_next >> DIV_FRAC_W) - 1
            frac_next = div_next & FRAC_MASK
        elif ev.bit_end:
            total = self.frac_acc + (self.div & FRAC_MASK)
            carry, frac_next = total >> DIV_FRAC_W, total & FRAC_MASK
            bit_left_next = ((self.div >> DIV_FRAC_W) - 1 + carry) & ((1 << BIT_LEFT_W) - 1)
        elif busy:
            bit_left_next = self.bit_left - 1

        # Data: snapshot, pulse counters and their samples, overrun counter and its sample.
        if ev.start:
            self.snapshot = list(inputs.hk_in)
            self.sample = list(self.count)
            self.count = [(inputs.pulse_in >> index) & 1 for index in range(prm.num_pulse)]
            self.ovr_sample = self.ovr_count
            self.ovr_count = 0
        else:
            for index in range(prm.num_pulse):
                if (inputs.pulse_in >> index) & 1 and self.count[index] < prm.cnt_max:
                    self.count[index] += 1
            if ev.overrun and self.ovr_count < OVR_MAX:
                self.ovr_count += 1

        self.tmr_err = int(self.disagree)
        self.disagree = False
        self.period_cnt = period_next
        self.mode, self.byte_idx, self.fcnt = mode_next, idx_next, fcnt_next
        self.crc = crc_next
        self.shift, self.bit_idx = shift_next, bit_idx_next
        self.div, self.bit_left, self.frac_acc = div_next, bit_left_next, frac_next
        return ev

    # ------------------------------------------------------------------ skipping
    def quiet_cycles(self):
        """Cycles from now in which, with no trigger, no pulse and period 0, no output changes
        and only the bit counter moves: the rest of the current bit but its last cycle; 0 when
        idle, right after a disagreement, or with the period counter not yet at 0."""
        if not self.busy or self.disagree or self.tmr_err or self.period_cnt:
            return 0
        return self.bit_left

    def skip(self, cycles):
        """cycles quiet cycles at once (see quiet_cycles), with no trigger, no pulse and period
        0 in each."""
        assert 0 <= cycles <= self.quiet_cycles()
        self.bit_left -= cycles
