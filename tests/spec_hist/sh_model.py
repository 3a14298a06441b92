"""Cycle-level reference model of spec_hist, written from its specification: the bin mapping,
the accumulation pipeline (M, D, C, W, H1, H2) with the hazard unit's nearest-match
forwarding, the bank control states with the swap, the held swap and its late flag, the clear
after reset, the per-bank period counters and the readout error counters, the readout's issue
rule, its stages R, X and Y, read-and-clear and output FIFO, the error reports and the memory
pins of both banks. Read data goes undecoded into a register in both paths (stage C's raw word,
the readout's Y raw word) and is decoded in the next cycle, so that an upset planted into one
of those registers can be mirrored here.

The model keeps each bank as a dictionary of codewords (bin -> codeword, unknown until
written), coded with the independent Hsiao model, so that upsets the bench puts into the SRAM
models can be put into the model's banks too. Beside the pipeline it keeps a plain tally:
per bank and period, a dictionary of the counts of every accepted event, for the tests to
compare the pipeline's result with.

Cycle t: outputs() gives the ports in cycle t (functions of the state at its start; every
output is registered); step() takes the inputs sampled at the end of cycle t and moves to
cycle t+1.
"""

from dataclasses import dataclass, field

from model import hsiao

WORD_W = 32
HDR_WORDS = 8
HDR_MARK = 0xA5
PERIOD_W = 16
HDR_COUNT_W = 32
ERR_COUNT_W = 16
ACC_DEPTH = 4
FWD_DEPTH = 3
DRAIN_CYCLES = 4
RO_FIFO_DEPTH = 4
RO_FIFO_PTR_W = 3
RO_LATENCY = 4

INIT, CLEAR, ACCUM, DRAIN, READOUT = 0, 1, 2, 3, 4
STATE_NAMES = {INIT: "INIT", CLEAR: "CLEAR", ACCUM: "ACCUM", DRAIN: "DRAIN",
               READOUT: "READOUT"}
LIVE_STATES = (ACCUM, DRAIN, READOUT)

KIND_IN_RANGE, KIND_UNDERFLOW, KIND_OVERFLOW = 0, 1, 2

# Header word indices.
HDR_ID, HDR_LIVE, HDR_EVENTS, HDR_UNDERFLOW, HDR_OVERFLOW, HDR_SATURATED = 0, 1, 2, 3, 4, 5
HDR_ACC_ERRORS, HDR_RO_ERRORS = 6, 7

COUNT_NAMES = ("live", "events", "underflow", "overflow", "saturated", "acc_corr",
               "acc_uncorr")
COUNT_WIDTHS = {"live": HDR_COUNT_W, "events": HDR_COUNT_W, "underflow": HDR_COUNT_W,
                "overflow": HDR_COUNT_W, "saturated": HDR_COUNT_W, "acc_corr": ERR_COUNT_W,
                "acc_uncorr": ERR_COUNT_W}


def clog2(value):
    return (value - 1).bit_length()


@dataclass(frozen=True)
class Params:
    value_w: int = 16
    num_bins: int = 1024
    bin_count_w: int = 24
    tmr_ctrl: int = 1

    @classmethod
    def from_dict(cls, values):
        return cls(value_w=values.get("VALUE_W", 16), num_bins=values.get("NUM_BINS", 1024),
                   bin_count_w=values.get("BIN_COUNT_W", 24),
                   tmr_ctrl=values.get("TMR_CTRL", 1))

    def verilog(self):
        return {"VALUE_W": self.value_w, "NUM_BINS": self.num_bins,
                "BIN_COUNT_W": self.bin_count_w, "TMR_CTRL": self.tmr_ctrl}

    @property
    def shift_w(self):
        return clog2(self.value_w) if self.value_w > 1 else 1

    @property
    def bin_w(self):
        return clog2(self.num_bins) if self.num_bins > 1 else 1

    @property
    def check_w(self):
        return hsiao.check_width(self.bin_count_w)

    @property
    def code_w(self):
        return self.bin_count_w + self.check_w

    @property
    def idx_w(self):
        return clog2(HDR_WORDS + self.num_bins + 1)

    @property
    def count_max(self):
        return (1 << self.bin_count_w) - 1

    @property
    def readout_words(self):
        return HDR_WORDS + self.num_bins

    def ctrl_bits(self):
        """Bits per replica of the bank control's TMR register."""
        return 3 + 1 + 1 + 1 + self.bin_w + PERIOD_W

    def ro_bits(self):
        """Bits per replica of the readout control's TMR register."""
        return sum(width for _, width in self.ro_layout())

    def ro_layout(self):
        """Fields of ro_state_t and their widths, first field in the top bits."""
        return [("issue_idx", self.idx_w), ("rd_valid", 1), ("rd_idx", self.idx_w),
                ("cap_valid", 1), ("cap_idx", self.idx_w), ("dec_valid", 1),
                ("dec_idx", self.idx_w), ("fifo_wr", RO_FIFO_PTR_W),
                ("fifo_rd", RO_FIFO_PTR_W)]

    def ro_fields(self):
        """(lowest bit, width) of every field of the readout control register."""
        fields, pos = {}, self.ro_bits()
        for name, width in self.ro_layout():
            pos -= width
            fields[name] = (pos, width)
        return fields

    def readout_cycles(self, stalls=0):
        """Cycles from the first out_valid to the last word taken, inclusive."""
        return self.readout_words + stalls

    def swap_to_accum(self, stalls=0):
        """Cycles from the swap cycle n to the first ACCUM cycle (n + this)."""
        return DRAIN_CYCLES + RO_LATENCY + self.readout_words + stalls + 1


def classify(params, value, offset, shift):
    """(kind, bin) of one value, as sh_bin_map maps it."""
    if value < offset:
        return KIND_UNDERFLOW, 0
    scaled = (value - offset) >> shift if shift < params.value_w else 0
    if scaled >= params.num_bins:
        return KIND_OVERFLOW, 0
    return KIND_IN_RANGE, scaled


def sat_add(value, width):
    return min(value + 1, (1 << width) - 1)


@dataclass
class Token:
    bank: int
    kind: int
    bin: int


@dataclass
class DStage:
    bank: int
    bin: int
    raw: object              # the word on the read pins in D, or None if never written


@dataclass
class CStage:
    bank: int
    bin: int
    select: object           # "W", "H1", "H2" or None (the RAM word)
    raw: object              # the raw word loaded from the read pins, undecoded


@dataclass
class Written:
    bank: int
    bin: int
    count: int


@dataclass
class Result:
    bank: int
    bin: int
    saturated: bool = False
    corrected: bool = False
    uncorrectable: bool = False


@dataclass
class RoStage:
    idx: int
    raw: object = None       # a bin word's codeword: on the read data pins in X, in the raw
                             # word register in Y


def zero_counts():
    return {name: 0 for name in COUNT_NAMES}


@dataclass
class PeriodRecord:
    """One period as the plain tally saw it: its bank, number and the counts of its events."""
    bank: int
    number: int
    bins: dict = field(default_factory=dict)
    events: int = 0
    underflow: int = 0
    overflow: int = 0


class ShModel:
    def __init__(self, params):
        self.params = params
        self.banks = [dict(), dict()]
        self.cycle_no = 0
        self.reset()

    # ------------------------------------------------------------------ state
    def reset(self):
        """rst_n low: every control register, token valid and counter at its reset value; the
        banks and the pipeline's data fields keep their contents."""
        self.state = INIT
        self.acc_bank = 0
        self.pending = 0
        self.late = 0
        self.ptr = 0
        self.period = 0
        self.m_stage = None
        self.d_stage = None
        self.c_stage = None
        self.w_stage = None
        self.h1_stage = None
        self.h2_stage = None
        self.counts = [zero_counts(), zero_counts()]
        self.ro_corr = 0
        self.ro_uncorr = 0
        self.corr_pulse = 0
        self.uncorr_pulse = 0
        self.err_bank = 0
        self.err_bin = 0
        self.ro_issue = 0
        self.ro_r = None
        self.ro_x = None
        self.ro_y = None
        self.fifo = [None] * RO_FIFO_DEPTH
        self.fifo_wr = 0
        self.fifo_rd = 0
        # Bookkeeping for the benches (not state of the block).
        self.events = []                 # per cycle: what happened, for tests
        self.tally = None
        self.periods_done = []           # PeriodRecord of every swapped period, in order
        self.readouts = []               # predicted readout words, one list per readout
        self.current_readout = None
        self.swap_cycles = []
        self.accepted_total = 0

    def start_tally(self):
        self.tally = PeriodRecord(bank=self.acc_bank, number=self.period)

    def fifo_count(self):
        return (self.fifo_wr - self.fifo_rd) % (1 << RO_FIFO_PTR_W)

    @property
    def ro_bank(self):
        return 1 - self.acc_bank

    def in_ready(self):
        return int(self.state in LIVE_STATES)

    # ------------------------------------------------------------------ ports
    def read_cmds(self):
        """(en, addr) of each bank's read port in this cycle."""
        cmds = [(0, 0), (0, 0)]
        ro_read = self._ro_read()
        if ro_read is not None:
            cmds[ro_read[0]] = (1, ro_read[1])
        token = self.m_stage
        if token is not None and token.kind == KIND_IN_RANGE:
            cmds[token.bank] = (1, token.bin)
        return cmds

    def _ro_read(self):
        if self.state == READOUT and self.ro_r is not None and self.ro_r.idx >= HDR_WORDS:
            return self.ro_bank, self.ro_r.idx - HDR_WORDS
        return None

    def _ro_clear_write(self):
        if self.state == READOUT and self.ro_x is not None and self.ro_x.idx >= HDR_WORDS:
            return self.ro_bank, self.ro_x.idx - HDR_WORDS
        return None

    def write_cmds(self):
        """(en, addr, codeword) of each bank's write port in this cycle."""
        if self.state == CLEAR and self.ptr < self.params.num_bins:
            return [(1, self.ptr, 0), (1, self.ptr, 0)]
        cmds = [(0, 0, 0), (0, 0, 0)]
        clear = self._ro_clear_write()
        if clear is not None:
            cmds[clear[0]] = (1, clear[1], 0)
        if self.w_stage is not None:
            written = self.w_stage
            cmds[written.bank] = (1, written.bin, self.encode(written.count))
        return cmds

    def outputs(self):
        """Every port of the block in this cycle, tmr_err aside (the bench's)."""
        count = self.fifo_count()
        out = {"in_ready": self.in_ready(), "acc_bank": self.acc_bank,
               "swap_pending": self.pending, "corr_pulse": self.corr_pulse,
               "uncorr_pulse": self.uncorr_pulse, "err_bank": self.err_bank,
               "err_bin": self.err_bin}
        if count:
            data, uncorr, last = self.fifo[self.fifo_rd % RO_FIFO_DEPTH]
            out.update(out_valid=1, out_data=data, out_uncorr=uncorr, out_last=last)
        else:
            out.update(out_valid=0, out_data=0, out_uncorr=0, out_last=0)
        for bank, (en, addr) in enumerate(self.read_cmds()):
            out[f"mem{bank}_rd_en"] = en
            out[f"mem{bank}_rd_addr"] = addr
        for bank, (en, addr, data) in enumerate(self.write_cmds()):
            out[f"mem{bank}_wr_en"] = en
            out[f"mem{bank}_wr_addr"] = addr
            out[f"mem{bank}_wr_data"] = data
        return out

    # ------------------------------------------------------------------ code
    def encode(self, count):
        return hsiao.encode(count, self.params.bin_count_w)

    def decode(self, raw):
        """(status, corrected count, data bits as read)."""
        status, data, _ = hsiao.decode(raw, self.params.bin_count_w)
        return status, data, raw & self.params.count_max

    def upset_c_raw(self, mask):
        """An upset of stage C's raw word register in this cycle (bits of mask flipped)."""
        if self.c_stage is None or self.c_stage.raw is None:
            raise AssertionError("no raw word in stage C to upset")
        self.c_stage.raw ^= mask

    def upset_ro_raw(self, mask):
        """An upset of the readout's Y raw word register while its bin word is in Y."""
        if self.ro_y is None or self.ro_y.raw is None:
            raise AssertionError("no bin word in the readout's Y stage to upset")
        self.ro_y.raw ^= mask

    def flip(self, bank, bin_index, mask):
        """An upset in the model's bank: stored bits flipped before this cycle's accesses, as
        the bench flips them in the SRAM model."""
        word = self.banks[bank].get(bin_index)
        if word is not None:
            self.banks[bank][bin_index] = word ^ mask

    def stored_count(self, bank, bin_index):
        """(status, count) of a stored word, for tests."""
        word = self.banks[bank].get(bin_index)
        if word is None:
            return None, None
        status, count, _ = self.decode(word)
        return status, count

    # ------------------------------------------------------------------ one cycle
    def step(self, rst_n=1, in_valid=0, in_value=0, bin_offset=0, bin_shift=0, period_end=0,
             out_ready=0):
        """Inputs sampled at the end of this cycle; afterwards the state is that of the next
        cycle. Returns a dict of what happened in this cycle (accepted, taken, swap, ...)."""
        self.cycle_no += 1
        if not rst_n:
            self.reset()
            return {"reset": True}
        prm = self.params
        happened = {}
        state = self.state

        # Acceptance and bin mapping (register M).
        accepted = bool(in_valid) and bool(self.in_ready())
        next_m = None
        if accepted:
            kind, bin_index = classify(prm, in_value, bin_offset, bin_shift)
            next_m = Token(self.acc_bank, kind, bin_index)
            happened["accepted"] = next_m
            self.accepted_total += 1
            if self.tally is not None:
                self.tally.events += 1
                if kind == KIND_UNDERFLOW:
                    self.tally.underflow += 1
                elif kind == KIND_OVERFLOW:
                    self.tally.overflow += 1
                else:
                    self.tally.bins[bin_index] = self.tally.bins.get(bin_index, 0) + 1

        # Reads sampled at the end of this cycle (before this edge's writes).
        next_d = None
        token = self.m_stage
        if token is not None and token.kind == KIND_IN_RANGE:
            next_d = DStage(token.bank, token.bin, self.banks[token.bank].get(token.bin))
        ro_read = self._ro_read()
        ro_raw = self.banks[ro_read[0]].get(ro_read[1]) if ro_read is not None else None

        # Stage D: the read pins' word into C's raw word, undecoded; the hazard compare with C,
        # W and H1, the nearest match winning.
        next_c = None
        if self.d_stage is not None:
            stage = self.d_stage
            select = None
            for name, other in (("W", self.c_stage), ("H1", self.w_stage),
                                ("H2", self.h1_stage)):
                if other is not None and (other.bank, other.bin) == (stage.bank, stage.bin):
                    select = name
                    break
            next_c = CStage(stage.bank, stage.bin, select, stage.raw)

        # Stage C: decode of the raw word, base, increment with saturation or restart, into W.
        next_w, result = None, None
        if self.c_stage is not None:
            stage = self.c_stage
            result = Result(stage.bank, stage.bin)
            if stage.select is not None:
                source = {"W": self.w_stage, "H1": self.h1_stage, "H2": self.h2_stage}
                base = source[stage.select].count
                from_ram = False
            else:
                if stage.raw is None:
                    raise AssertionError(
                        f"bank {stage.bank} bin {stage.bin}: read from the RAM before the "
                        f"word was ever written (the clear after reset missed it)")
                status, base, _ = self.decode(stage.raw)
                from_ram = True
            if from_ram and status == hsiao.UNCORRECTABLE:
                new_count = 1
                result.uncorrectable = True
            elif base == prm.count_max:
                new_count = base
                result.saturated = True
            else:
                new_count = base + 1
            # A single error corrected from the RAM is reported whether or not the bin was
            # saturated; uncorrectable comes alone.
            result.corrected = (from_ram and status == hsiao.CORRECTED)
            next_w = Written(stage.bank, stage.bin, new_count)
            happened["result"] = result

        # Writes at the end of this cycle, each bank's port to one source.
        writes = self.write_cmds()

        # Readout stream.
        count = self.fifo_count()
        taken = count > 0 and bool(out_ready)
        ro_err = None
        header7 = False
        done = False
        next_issue, next_r, next_x, next_y = self.ro_issue, None, None, None
        next_fifo_wr, next_fifo_rd = self.fifo_wr, self.fifo_rd
        if state == READOUT:
            words = prm.readout_words
            in_flight = sum(int(stage is not None) for stage in (self.ro_r, self.ro_x,
                                                                 self.ro_y))
            issue = self.ro_issue < words and count - int(taken) + in_flight < RO_FIFO_DEPTH
            if issue:
                next_r = RoStage(self.ro_issue)
                next_issue = self.ro_issue + 1
            if self.ro_r is not None:
                next_x = RoStage(self.ro_r.idx, ro_raw)
            if self.ro_x is not None:
                next_y = RoStage(self.ro_x.idx, self.ro_x.raw)
            if taken:
                word = self.fifo[self.fifo_rd % RO_FIFO_DEPTH]
                happened["taken"] = word
                next_fifo_rd = (self.fifo_rd + 1) % (1 << RO_FIFO_PTR_W)
                done = bool(word[2])
            if self.ro_y is not None:
                # The issue rule keeps FIFO words plus words in flight within its depth.
                if count - int(taken) >= RO_FIFO_DEPTH:
                    raise AssertionError("readout FIFO full at a push: the issue rule broke")
                entry, ro_err, header7 = self._form_word(self.ro_y)
                self.fifo[self.fifo_wr % RO_FIFO_DEPTH] = entry
                next_fifo_wr = (self.fifo_wr + 1) % (1 << RO_FIFO_PTR_W)
        else:
            next_issue, next_r, next_x, next_y = 0, None, None, None
            next_fifo_wr = next_fifo_rd = 0
        if happened.get("taken") is not None and self.current_readout is not None:
            self.current_readout.append(happened["taken"])

        # Bank control.
        swap = False
        next_ctrl = dict(state=state, acc_bank=self.acc_bank, pending=self.pending,
                         late=self.late, ptr=self.ptr, period=self.period)
        if state == INIT:
            next_ctrl.update(state=CLEAR, ptr=0)
            if period_end:
                next_ctrl["pending"] = 1
        elif state == CLEAR:
            if self.ptr >= prm.num_bins:
                next_ctrl = dict(state=INIT, acc_bank=0, pending=0, late=0, ptr=0, period=0)
            elif self.ptr == prm.num_bins - 1:
                next_ctrl.update(state=ACCUM, ptr=0)
            else:
                next_ctrl["ptr"] = self.ptr + 1
            if period_end and next_ctrl["state"] != INIT:
                next_ctrl["pending"] = 1
        elif state == ACCUM:
            if period_end or self.pending:
                swap = True
                next_ctrl.update(state=DRAIN, acc_bank=1 - self.acc_bank,
                                 period=(self.period + 1) % (1 << PERIOD_W), late=self.pending,
                                 pending=0, ptr=DRAIN_CYCLES - 1)
        elif state == DRAIN:
            if period_end:
                next_ctrl["pending"] = 1
            if self.ptr > DRAIN_CYCLES - 1:
                next_ctrl["ptr"] = DRAIN_CYCLES - 1
            elif self.ptr == 0:
                next_ctrl["state"] = READOUT
            else:
                next_ctrl["ptr"] = self.ptr - 1
        elif state == READOUT:
            if period_end:
                next_ctrl["pending"] = 1
            if done:
                next_ctrl["state"] = ACCUM
        else:
            next_ctrl = dict(state=INIT, acc_bank=0, pending=0, late=0, ptr=0, period=0)

        # Period counters and the readout error counters.
        if state in (INIT, CLEAR):
            self.counts = [zero_counts(), zero_counts()]
            self.ro_corr = self.ro_uncorr = 0
        else:
            if state in LIVE_STATES:
                self._count(self.acc_bank, "live")
            if self.m_stage is not None:
                token = self.m_stage
                self._count(token.bank, "events")
                if token.kind == KIND_UNDERFLOW:
                    self._count(token.bank, "underflow")
                elif token.kind == KIND_OVERFLOW:
                    self._count(token.bank, "overflow")
            if result is not None:
                if result.saturated:
                    self._count(result.bank, "saturated")
                if result.corrected:
                    self._count(result.bank, "acc_corr")
                if result.uncorrectable:
                    self._count(result.bank, "acc_uncorr")
            if swap:
                self.counts[1 - self.acc_bank] = zero_counts()
            if header7:
                self.ro_corr = self.ro_uncorr = 0
            elif ro_err == hsiao.CORRECTED:
                self.ro_corr = sat_add(self.ro_corr, ERR_COUNT_W)
            elif ro_err == hsiao.UNCORRECTABLE:
                self.ro_uncorr = sat_add(self.ro_uncorr, ERR_COUNT_W)

        # Error reports of stage C, in the next cycle.
        self.corr_pulse = int(bool(result and result.corrected))
        self.uncorr_pulse = int(bool(result and result.uncorrectable))
        if self.corr_pulse or self.uncorr_pulse:
            self.err_bank, self.err_bin = result.bank, result.bin
            happened["report"] = ("corrected" if self.corr_pulse else "uncorrectable",
                                  result.bank, result.bin)

        # Memory writes land at this edge, after the reads above.
        for bank, (en, addr, data) in enumerate(writes):
            if en:
                self.banks[bank][addr] = data

        # Bookkeeping of periods for the tests.
        if swap:
            happened["swap"] = True
            self.swap_cycles.append(self.cycle_no)
            if self.tally is not None:
                self.periods_done.append(self.tally)
            self.tally = PeriodRecord(bank=next_ctrl["acc_bank"], number=next_ctrl["period"])
        if state != READOUT and next_ctrl["state"] == READOUT:
            self.current_readout = []
        if done:
            self.readouts.append(self.current_readout)
            self.current_readout = None
            happened["readout_done"] = True
        if state in (INIT, CLEAR) and next_ctrl["state"] == ACCUM:
            self.tally = PeriodRecord(bank=next_ctrl["acc_bank"], number=next_ctrl["period"])

        # Move every register to the next cycle.
        self.m_stage = next_m
        self.d_stage = next_d
        self.c_stage = next_c
        self.h2_stage = self.h1_stage
        self.h1_stage = self.w_stage
        self.w_stage = next_w
        self.ro_issue, self.ro_r, self.ro_x, self.ro_y = next_issue, next_r, next_x, next_y
        self.fifo_wr, self.fifo_rd = next_fifo_wr, next_fifo_rd
        self.state = next_ctrl["state"]
        self.acc_bank = next_ctrl["acc_bank"]
        self.pending = next_ctrl["pending"]
        self.late = next_ctrl["late"]
        self.ptr = next_ctrl["ptr"]
        self.period = next_ctrl["period"]
        return happened

    def _count(self, bank, name):
        self.counts[bank][name] = sat_add(self.counts[bank][name], COUNT_WIDTHS[name])

    def _form_word(self, stage):
        """The FIFO entry (data, uncorr, last) of the word in Y; its readout error; whether it
        is header word 7."""
        prm = self.params
        idx = stage.idx
        last = int(idx == prm.readout_words - 1)
        if idx < HDR_WORDS:
            counts = self.counts[self.ro_bank]
            finished = (self.period - 1) % (1 << PERIOD_W)
            data = {
                HDR_ID: (HDR_MARK << 24) | (self.late << 16) | finished,
                HDR_LIVE: counts["live"],
                HDR_EVENTS: counts["events"],
                HDR_UNDERFLOW: counts["underflow"],
                HDR_OVERFLOW: counts["overflow"],
                HDR_SATURATED: counts["saturated"],
                HDR_ACC_ERRORS: (counts["acc_corr"] << 16) | counts["acc_uncorr"],
                HDR_RO_ERRORS: (self.ro_corr << 16) | self.ro_uncorr,
            }[idx]
            return (data, 0, last), None, idx == HDR_RO_ERRORS
        if stage.raw is None:
            raise AssertionError(f"readout of bin {idx - HDR_WORDS} of bank {self.ro_bank}: "
                                 f"the word was never written")
        status, count, as_read = self.decode(stage.raw)
        if status == hsiao.UNCORRECTABLE:
            return (as_read, 1, last), status, False
        return (count, 0, last), status, False


def header_fields(words):
    """The header of one readout as a dict, for messages and tests."""
    ident = words[HDR_ID]
    return {"mark": ident >> 24, "late": (ident >> 16) & 1, "period": ident & 0xFFFF,
            "zero": (ident >> 17) & 0x7F, "live": words[HDR_LIVE],
            "events": words[HDR_EVENTS], "underflow": words[HDR_UNDERFLOW],
            "overflow": words[HDR_OVERFLOW], "saturated": words[HDR_SATURATED],
            "acc_corr": words[HDR_ACC_ERRORS] >> 16,
            "acc_uncorr": words[HDR_ACC_ERRORS] & 0xFFFF,
            "ro_corr": words[HDR_RO_ERRORS] >> 16, "ro_uncorr": words[HDR_RO_ERRORS] & 0xFFFF}


def describe_word(index, word):
    names = {HDR_ID: "header 0 (mark, late, period)", HDR_LIVE: "header 1 (live)",
             HDR_EVENTS: "header 2 (events)", HDR_UNDERFLOW: "header 3 (underflow)",
             HDR_OVERFLOW: "header 4 (overflow)", HDR_SATURATED: "header 5 (saturated)",
             HDR_ACC_ERRORS: "header 6 (accumulation errors)",
             HDR_RO_ERRORS: "header 7 (readout errors)"}
    return names.get(index, f"word {index} (bin {index - HDR_WORDS})")
