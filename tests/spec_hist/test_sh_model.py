"""The spec_hist model against the specification's own figures and against a plain tally of
the accepted events: the clear after reset, the pipeline depth and the cycle a count is visible,
forwarding at every distance, the swap timeline and the readout time, back-pressure, the held
swap and its late flag, saturation, under- and overflow, the error reports and restarts, the
readout path's errors in the next header."""

import random

import pytest

from model import hsiao
from spec_hist import sh_stim
from spec_hist.sh_model import (ACCUM, CLEAR, DRAIN, DRAIN_CYCLES, HDR_MARK, HDR_WORDS, INIT,
                                READOUT, RO_FIFO_DEPTH, RO_LATENCY, ShModel, Params,
                                header_fields)

DEFAULT = Params()
SMALL = Params(value_w=10, num_bins=40, bin_count_w=8, tmr_ctrl=0)


class Driver:
    """Runs the model cycle by cycle with a source of values, period_end strobes and a ready
    pattern; records the ports of every cycle."""

    def __init__(self, params, seed=1, offset=0, shift=0):
        self.model = ShModel(params)
        self.params = params
        self.rng = random.Random(seed)
        self.mapping = sh_stim.Mapping(params.value_w, params.num_bins, offset, shift)
        self.source = None
        self.period_end_at = set()
        self.ready = lambda cycle: 1
        self.cycle = 0
        self.trace = []
        self.taken = []
        self.accepted = []
        self.model.step(rst_n=0)

    def run(self, cycles):
        for _ in range(cycles):
            self.one()

    def one(self):
        model = self.model
        out = model.outputs()
        self.trace.append(out)
        value = self.source.peek() if self.source is not None else None
        ready = self.ready(self.cycle)
        happened = model.step(rst_n=1, in_valid=int(value is not None),
                              in_value=value or 0, bin_offset=self.mapping.offset,
                              bin_shift=self.mapping.shift,
                              period_end=int(self.cycle in self.period_end_at),
                              out_ready=ready)
        if self.source is not None:
            if value is not None and out["in_ready"]:
                self.source.take()
                self.accepted.append((self.cycle, value))
            else:
                self.source.idle_cycle()
        if "taken" in happened:
            self.taken.append((self.cycle, happened["taken"]))
        self.cycle += 1
        return happened

    def until_accum(self, limit=100000):
        for _ in range(limit):
            if self.model.state == ACCUM:
                return
            self.one()
        raise AssertionError("not back in ACCUM")

    def feed(self, bins, gap_prob=0.0):
        self.source = sh_stim.Source(self.mapping, bins, self.rng, gap_prob=gap_prob, max_gap=3)

    def flush(self, limit=200000):
        """Source empty, last period ended, all readouts done."""
        while self.source is not None and not self.source.done:
            self.one()
        for _ in range(ACC_SETTLE):
            self.one()
        self.period_end_at.add(self.cycle)
        self.one()
        self.until_accum(limit)


ACC_SETTLE = 8


def expected_bins(params, record):
    return [min(record.bins.get(b, 0), params.count_max) for b in range(params.num_bins)]


def saturated_of(params, record):
    return sum(max(0, count - params.count_max) for count in record.bins.values())


def check_readouts_against_tally(drv):
    """Every finished period's readout equals the plain tally of its events."""
    model, prm = drv.model, drv.params
    assert len(model.readouts) == len(model.periods_done)
    for readout, record in zip(model.readouts, model.periods_done):
        words = [word for word, _, _ in readout]
        flags = [flag for _, flag, _ in readout]
        lasts = [last for _, _, last in readout]
        assert len(words) == prm.readout_words
        assert lasts == [0] * (prm.readout_words - 1) + [1]
        assert not any(flags)
        head = header_fields(words)
        assert head["mark"] == HDR_MARK and head["zero"] == 0
        assert head["period"] == record.number
        assert head["events"] == record.events
        assert head["underflow"] == record.underflow
        assert head["overflow"] == record.overflow
        assert head["saturated"] == saturated_of(prm, record)
        assert words[HDR_WORDS:] == expected_bins(prm, record)


def test_clear_after_reset():
    drv = Driver(SMALL)
    for cycle in range(SMALL.num_bins + 3):
        out = drv.model.outputs()
        if cycle <= SMALL.num_bins:
            assert out["in_ready"] == 0
        else:
            assert out["in_ready"] == 1
        if 1 <= cycle <= SMALL.num_bins:
            for bank in (0, 1):
                assert (out[f"mem{bank}_wr_en"], out[f"mem{bank}_wr_addr"],
                        out[f"mem{bank}_wr_data"]) == (1, cycle - 1, 0)
        else:
            assert out["mem0_wr_en"] == out["mem1_wr_en"] == 0
        drv.one()
    assert drv.model.state == ACCUM
    assert all(drv.model.banks[bank][b] == 0 for bank in (0, 1) for b in range(SMALL.num_bins))


def test_pipeline_depth_and_visibility():
    """An event accepted in cycle t: read pins in t+1, write pins in t+4; a read from t+5 on
    returns the new count (so distance 4 reads the RAM)."""
    drv = Driver(DEFAULT)
    drv.until_accum()
    start = drv.cycle
    drv.feed([5])
    drv.run(8)
    trace = drv.trace[start:]
    assert trace[1]["mem0_rd_en"] == 1 and trace[1]["mem0_rd_addr"] == 5
    assert trace[4]["mem0_wr_en"] == 1 and trace[4]["mem0_wr_addr"] == 5
    assert trace[4]["mem0_wr_data"] == hsiao.encode(1, DEFAULT.bin_count_w)
    assert sum(out["mem0_wr_en"] for out in trace) == 1
    assert drv.model.stored_count(0, 5) == (hsiao.CLEAN, 1)


@pytest.mark.parametrize("distance", range(1, 8))
def test_every_distance_counts_once(distance):
    drv = Driver(DEFAULT, seed=distance)
    drv.until_accum()
    drv.feed(sh_stim.repeat_at_distance(drv.rng, DEFAULT.num_bins, 17, distance, 50))
    drv.flush()
    record = drv.model.periods_done[0]
    assert record.bins[17] == 50
    check_readouts_against_tally(drv)


def test_same_bin_every_cycle_saturates():
    drv = Driver(SMALL, seed=3)
    drv.until_accum()
    drv.feed(sh_stim.same_bin(7, 3000))
    drv.flush()
    words = [word for word, _, _ in drv.model.readouts[0]]
    head = header_fields(words)
    assert words[HDR_WORDS + 7] == 255
    assert head["saturated"] == 3000 - 255 and head["events"] == 3000
    check_readouts_against_tally(drv)


@pytest.mark.parametrize("kind", ["uniform", "peak", "bursts", "pairs", "values"])
def test_random_streams_with_swaps(kind):
    prm = SMALL if kind in ("peak", "values") else DEFAULT
    drv = Driver(prm, seed=11, offset=3 if kind == "values" else 0,
                 shift=1 if kind == "values" else 0)
    drv.until_accum()
    rng = drv.rng
    count = 6000
    bins = {"uniform": lambda: sh_stim.uniform_bins(rng, prm.num_bins, count),
            "peak": lambda: sh_stim.narrow_peak(rng, prm.num_bins, count, 20, 1.5),
            "bursts": lambda: sh_stim.bursts_on_one_bin(rng, prm.num_bins, count, 900),
            "pairs": lambda: sh_stim.pairs_at_distance(rng, prm.num_bins, 6, count),
            "values": lambda: sh_stim.uniform_values(rng, drv.mapping, count)}[kind]()
    drv.feed(bins, gap_prob=0.1)
    drv.period_end_at = {drv.cycle + k for k in (700, 2500, 2510, 4000)}
    drv.ready = lambda cycle: int(rng.random() < 0.7)
    drv.flush()
    assert len(drv.model.readouts) >= 4
    check_readouts_against_tally(drv)
    total = sum(record.events for record in drv.model.periods_done)
    assert total == len(drv.accepted) == count


def test_swap_timeline_and_readout_time():
    prm = SMALL
    drv = Driver(prm, seed=4)
    drv.until_accum()
    drv.run(10)
    swap = drv.cycle
    drv.period_end_at = {swap}
    drv.run(1)
    assert drv.model.state == DRAIN and drv.model.acc_bank == 1
    drv.run(DRAIN_CYCLES)
    assert drv.model.state == READOUT
    drv.until_accum()
    valid = [index for index, out in enumerate(drv.trace) if out["out_valid"]]
    assert valid[0] == swap + DRAIN_CYCLES + 1 + RO_LATENCY
    assert valid == list(range(valid[0], valid[0] + prm.readout_words))
    assert drv.cycle == swap + prm.swap_to_accum()
    # The swap timeline's own figures: word w offered in n+9+w, ACCUM again in n+9+H+B.
    assert RO_LATENCY == 4 and valid[0] == swap + 9
    assert drv.cycle == swap + 9 + prm.readout_words


def test_readout_back_pressure_adds_one_per_stall():
    prm = SMALL
    drv = Driver(prm, seed=5)
    drv.until_accum()
    rng = random.Random(5)
    pattern = {}
    drv.ready = lambda cycle: pattern.setdefault(cycle, int(rng.random() < 0.5))
    swap = drv.cycle
    drv.period_end_at = {swap}
    drv.run(1)
    drv.until_accum()
    valid = [index for index, out in enumerate(drv.trace) if out["out_valid"]]
    stalls = sum(1 for index in valid if not pattern[index])
    assert valid[0] == swap + DRAIN_CYCLES + 1 + RO_LATENCY
    assert valid[-1] - valid[0] + 1 == prm.readout_cycles(stalls)
    assert valid == list(range(valid[0], valid[-1] + 1))
    assert drv.cycle == swap + prm.swap_to_accum(stalls)
    # Held words do not change while stalled.
    for index in valid[:-1]:
        if not pattern[index]:
            assert drv.trace[index + 1]["out_data"] == drv.trace[index]["out_data"]


def test_held_swap_and_late_flag():
    prm = SMALL
    drv = Driver(prm, seed=6)
    drv.period_end_at = {3}                 # during CLEAR: period 0 ends after one cycle, late
    drv.until_accum()
    assert drv.model.pending == 1
    first = drv.cycle
    drv.feed([2])
    drv.run(1)
    assert drv.model.state == DRAIN
    drv.source = None
    drv.period_end_at = {drv.cycle + 20}    # during READOUT: held
    drv.until_accum()
    assert drv.model.pending == 1
    drv.run(1)
    assert drv.model.state == DRAIN
    drv.period_end_at = set()
    drv.until_accum()
    first_head = header_fields([word for word, _, _ in drv.model.readouts[0]])
    second_head = header_fields([word for word, _, _ in drv.model.readouts[1]])
    assert (first_head["period"], first_head["late"], first_head["live"],
            first_head["events"]) == (0, 1, 1, 1)
    assert drv.model.readouts[0][HDR_WORDS + 2][0] == 1
    assert (second_head["period"], second_head["late"]) == (1, 1)
    assert second_head["live"] == drv.model.swap_cycles[1] - drv.model.swap_cycles[0]
    assert first == prm.num_bins + 1


def test_single_error_corrected_and_reported():
    prm = DEFAULT
    drv = Driver(prm, seed=7)
    drv.until_accum()
    drv.feed([9, 9, 9])
    drv.run(10)
    drv.model.flip(0, 9, 1 << 4)
    assert drv.model.stored_count(0, 9)[0] == hsiao.CORRECTED
    start = drv.cycle
    drv.feed([9])
    drv.run(8)
    trace = drv.trace[start:]
    assert [out["corr_pulse"] for out in trace] == [0, 0, 0, 0, 1, 0, 0, 0]
    assert (trace[5]["err_bank"], trace[5]["err_bin"]) == (0, 9)
    drv.flush()
    words = [word for word, _, _ in drv.model.readouts[0]]
    assert words[HDR_WORDS + 9] == 4
    assert header_fields(words)["acc_corr"] == 1


def test_double_error_restarts_at_one():
    prm = DEFAULT
    drv = Driver(prm, seed=8)
    drv.until_accum()
    drv.feed([9] * 5 + [3])
    drv.run(12)
    drv.model.flip(0, 9, (1 << 0) | (1 << 25))
    start = drv.cycle
    drv.feed([9, 9])
    drv.run(8)
    trace = drv.trace[start:]
    assert [out["uncorr_pulse"] for out in trace] == [0, 0, 0, 0, 1, 0, 0, 0]
    assert [out["corr_pulse"] for out in trace] == [0] * 8
    drv.flush()
    words = [word for word, _, _ in drv.model.readouts[0]]
    assert words[HDR_WORDS + 9] == 2 and words[HDR_WORDS + 3] == 1
    assert header_fields(words)["acc_uncorr"] == 1


def test_error_in_forwarded_word_ignored():
    """The word of a bin in flight is stale: an error in it is neither reported nor used."""
    drv = Driver(DEFAULT, seed=9)
    drv.until_accum()
    drv.feed([9, 9, 9, 9])
    drv.run(2)          # the first event's write is in flight
    drv.model.flip(0, 9, (1 << 1) | (1 << 2))
    drv.run(10)
    assert all(not out["uncorr_pulse"] and not out["corr_pulse"] for out in drv.trace)
    drv.flush()
    assert drv.model.readouts[0][HDR_WORDS + 9][0] == 4


def test_readout_errors_in_next_header():
    prm = SMALL
    drv = Driver(prm, seed=10)
    drv.until_accum()
    drv.feed([1] * 3 + [2] * 5)
    drv.run(20)
    drv.model.flip(0, 1, 1 << 5)
    drv.model.flip(0, 2, (1 << 0) | (1 << 1))
    drv.period_end_at = {drv.cycle}
    drv.run(1)
    drv.until_accum()
    first = drv.model.readouts[0]
    assert first[HDR_WORDS + 1] == (3, 0, 0)
    assert first[HDR_WORDS + 2] == ((5 ^ 3) & 0xFF, 1, 0)
    assert header_fields([w for w, _, _ in first])["ro_corr"] == 0
    drv.period_end_at = {drv.cycle}
    drv.run(1)
    drv.until_accum()
    second = header_fields([w for w, _, _ in drv.model.readouts[1]])
    assert (second["ro_corr"], second["ro_uncorr"]) == (1, 1)
    # Read-and-clear: bank 0 is zero again.
    assert all(drv.model.stored_count(0, b) == (hsiao.CLEAN, 0) for b in range(prm.num_bins))


def test_under_and_overflow_at_limits():
    prm = DEFAULT
    drv = Driver(prm, seed=12, offset=0xFFF0, shift=15)
    drv.until_accum()
    drv.feed(["under"] * 7 + [0] * 3)
    drv.flush()
    head = header_fields([w for w, _, _ in drv.model.readouts[0]])
    assert (head["underflow"], head["overflow"], head["events"]) == (7, 0, 10)
    drv = Driver(prm, seed=13, offset=0, shift=0)
    drv.until_accum()
    drv.feed(["over"] * 4 + [1023])
    drv.flush()
    words = [w for w, _, _ in drv.model.readouts[0]]
    assert header_fields(words)["overflow"] == 4 and words[HDR_WORDS + 1023] == 1


def test_reset_state_and_illegal_state():
    drv = Driver(SMALL)
    out = drv.model.outputs()
    assert drv.model.state == INIT
    assert all(value == 0 for value in out.values())
    drv.run(2)
    assert drv.model.state == CLEAR
    drv.model.state = 6
    drv.run(1)
    assert drv.model.state == INIT
    drv.until_accum()
    assert drv.model.state == ACCUM
    assert READOUT == 4


def test_single_error_in_saturated_bin():
    """Stage C: a single error in the RAM word of a saturated bin is corrected and reported
    beside the saturation (the count stays at the maximum, the event counts as saturated)."""
    drv = Driver(SMALL, seed=14)
    drv.until_accum()
    drv.feed([3] * 260)
    drv.run(270)
    drv.model.flip(0, 3, 1 << 2)
    start = drv.cycle
    drv.feed([3])
    drv.run(8)
    assert [out["corr_pulse"] for out in drv.trace[start:]] == [0, 0, 0, 0, 1, 0, 0, 0]
    drv.flush()
    head = header_fields([w for w, _, _ in drv.model.readouts[0]])
    assert (head["saturated"], head["acc_corr"]) == (6, 1)
    assert drv.model.readouts[0][HDR_WORDS + 3][0] == 255


def test_control_register_widths_and_layout():
    """The TMR table: 32 bits of bank control and 53 of readout control at the defaults; the
    readout control's fields in ro_state_t's order, the first in the top bits."""
    assert DEFAULT.ctrl_bits() == 32 and DEFAULT.ro_bits() == 53
    assert DEFAULT.idx_w == 11 and SMALL.idx_w == 6
    assert SMALL.ro_bits() == 4 * 6 + 3 + 2 * 3
    fields = DEFAULT.ro_fields()
    assert fields == {"issue_idx": (42, 11), "rd_valid": (41, 1), "rd_idx": (30, 11),
                      "cap_valid": (29, 1), "cap_idx": (18, 11), "dec_valid": (17, 1),
                      "dec_idx": (6, 11), "fifo_wr": (3, 3), "fifo_rd": (0, 3)}


def swap_now(drv):
    """period_end in this ACCUM cycle; returns the swap cycle n."""
    swap = drv.cycle
    drv.period_end_at = {swap}
    drv.run(1)
    assert drv.model.state == DRAIN
    return swap


def test_readout_stages_on_the_pins():
    """Without back-pressure a word is issued in every cycle from n+5: bin k is word H+k,
    issued in n+5+H+k, read on the pins in c+1, its zero write on the write pins in c+2, its
    readout error counted at the end of c+3, offered from c+4 = n+9+H+k."""
    prm = SMALL
    drv = Driver(prm, seed=21)
    drv.until_accum()
    drv.feed([1, 2, 2, 5])
    drv.run(12)
    drv.model.flip(0, 2, 1 << 3)
    swap = swap_now(drv)
    ro_corr = {}
    while drv.model.state != ACCUM:
        ro_corr[drv.cycle] = drv.model.ro_corr
        drv.one()
    for k in range(prm.num_bins):
        issue = swap + 5 + HDR_WORDS + k
        read, clear, offered = drv.trace[issue + 1], drv.trace[issue + 2], drv.trace[issue + 4]
        assert (read["mem0_rd_en"], read["mem0_rd_addr"]) == (1, k)
        assert (clear["mem0_wr_en"], clear["mem0_wr_addr"], clear["mem0_wr_data"]) == (1, k, 0)
        assert offered["out_valid"] == 1
        assert offered["out_data"] == {1: 1, 2: 2, 5: 1}.get(k, 0)
        assert offered["out_last"] == int(k == prm.num_bins - 1)
    # Bin 2's single error: counted at the end of its Y cycle, c+3.
    counted = swap + 5 + HDR_WORDS + 2 + 3
    assert ro_corr[counted] == 0 and ro_corr[counted + 1] == 1
    assert not any(out["mem0_rd_en"] for out in drv.trace[swap + 1:swap + 5 + HDR_WORDS + 1])


def test_readout_issue_rule_fills_the_fifo_exactly():
    """out_ready low from the first READOUT cycle: the issue rule lets exactly RO_FIFO_DEPTH
    words in (nothing issued waits for room), the first held on the output; with out_ready
    high again a word is taken in every cycle, with no gap."""
    prm = SMALL
    drv = Driver(prm, seed=22)
    drv.until_accum()
    stall_until = {}
    drv.ready = lambda cycle: int(cycle >= stall_until.get("end", 1 << 30))
    swap = swap_now(drv)
    drv.run(DRAIN_CYCLES + 20)
    assert drv.model.state == READOUT
    assert drv.model.ro_issue == RO_FIFO_DEPTH == 4 and drv.model.fifo_count() == 4
    assert drv.trace[-1]["out_valid"] == 1 and drv.trace[-1]["out_data"] >> 24 == HDR_MARK
    stall_until["end"] = drv.cycle
    drv.until_accum()
    valid = [index for index, out in enumerate(drv.trace) if out["out_valid"]]
    taken = [cycle for cycle, _ in drv.taken]
    assert valid[0] == swap + 9
    assert taken == list(range(stall_until["end"], stall_until["end"] + prm.readout_words))
    assert valid == list(range(valid[0], taken[-1] + 1))


@pytest.mark.parametrize("pattern", ["every_other", "every_third", "bursts", "first_and_last"])
def test_readout_back_pressure_patterns(pattern):
    """Fixed out_ready patterns: out_valid never falls inside the readout and the readout takes
    its words plus one cycle per stall."""
    prm = SMALL
    drv = Driver(prm, seed=23)
    drv.until_accum()
    drv.feed([3, 3, 7])
    drv.run(10)
    swap = swap_now(drv)
    first = swap + 9
    last = first + prm.readout_words - 1
    rule = {"every_other": lambda c: (c - first) % 2,
            "every_third": lambda c: int((c - first) % 3 != 0),
            "bursts": lambda c: int((c - first) % 11 >= (c - first) % 7),
            "first_and_last": lambda c: int(c not in (first, first + 1, last + 2))}[pattern]
    drv.ready = lambda cycle: rule(cycle) if cycle >= first else 1
    drv.until_accum()
    valid = [index for index, out in enumerate(drv.trace) if out["out_valid"]]
    stalls = sum(1 for index in valid if not drv.ready(index))
    assert valid[0] == first and stalls > 0
    assert valid == list(range(first, first + prm.readout_cycles(stalls)))
    assert drv.cycle == swap + prm.swap_to_accum(stalls)
    check_readouts_against_tally(drv)
    words = [word for word, _, _ in drv.model.readouts[0]]
    assert words[HDR_WORDS + 3] == 2 and words[HDR_WORDS + 7] == 1
    assert all(out["out_data"] == out["out_uncorr"] == out["out_last"] == 0
               for out in drv.trace if not out["out_valid"])


def plant_in_c(drv, bin_index, mask):
    """Runs until the token of bin_index is in stage C, then flips mask in its raw word;
    returns the cycle of stage C."""
    for _ in range(20):
        stage = drv.model.c_stage
        if stage is not None and stage.bin == bin_index:
            drv.model.upset_c_raw(mask)
            return drv.cycle
        drv.one()
    raise AssertionError(f"bin {bin_index} never reached stage C")


def test_c_raw_word_single_upset_corrected():
    """An upset of stage C's raw word is a single error that C's decoder corrects: reported in
    the next cycle (t+4), counted in header word 6, the count right."""
    prm = DEFAULT
    for bit in (0, 11, prm.bin_count_w - 1, prm.bin_count_w, prm.code_w - 1):
        drv = Driver(prm, seed=24)
        drv.until_accum()
        drv.feed([9, 9, 9])
        drv.run(10)
        drv.feed([9])
        stage_c = plant_in_c(drv, 9, 1 << bit)
        drv.run(6)
        pulses = [index for index, out in enumerate(drv.trace) if out["corr_pulse"]]
        assert pulses == [stage_c + 1]
        assert (drv.trace[stage_c + 1]["err_bank"], drv.trace[stage_c + 1]["err_bin"]) == (0, 9)
        drv.flush()
        words = [word for word, _, _ in drv.model.readouts[0]]
        assert words[HDR_WORDS + 9] == 4
        assert (header_fields(words)["acc_corr"], header_fields(words)["acc_uncorr"]) == (1, 0)


def test_c_raw_word_upset_on_a_single_error_restarts():
    """With a single error already in the RAM word, an upset of another bit of C's raw word
    makes a double error: the bin restarts at one, reported uncorrectable."""
    drv = Driver(DEFAULT, seed=25)
    drv.until_accum()
    drv.feed([9] * 5)
    drv.run(12)
    drv.model.flip(0, 9, 1 << 2)
    drv.feed([9])
    stage_c = plant_in_c(drv, 9, 1 << 17)
    drv.run(6)
    assert [i for i, out in enumerate(drv.trace) if out["uncorr_pulse"]] == [stage_c + 1]
    assert not any(out["corr_pulse"] for out in drv.trace)
    drv.flush()
    words = [word for word, _, _ in drv.model.readouts[0]]
    assert words[HDR_WORDS + 9] == 1 and header_fields(words)["acc_uncorr"] == 1


def test_c_raw_word_upset_ignored_when_forwarding():
    """A token that forwards ignores C's raw word: an upset there changes nothing."""
    drv = Driver(DEFAULT, seed=26)
    drv.until_accum()
    drv.feed([9, 9])
    drv.one()
    drv.one()
    plant_in_c(drv, 9, 1 << 3)           # the first token, from the RAM: corrected
    drv.one()
    assert drv.model.c_stage.bin == 9 and drv.model.c_stage.select == "W"
    drv.model.upset_c_raw(0b11)          # the second token forwards from W
    drv.run(6)
    assert sum(out["corr_pulse"] for out in drv.trace) == 1
    assert not any(out["uncorr_pulse"] for out in drv.trace)
    drv.flush()
    words = [word for word, _, _ in drv.model.readouts[0]]
    assert words[HDR_WORDS + 9] == 2 and header_fields(words)["acc_corr"] == 1


def test_ro_raw_word_upset():
    """An upset of the readout's Y raw word while its bin word is in Y: a single error that Y
    corrects (the word right, counted in the next header); on a word that already holds a
    single error, the word flagged uncorrectable (and counted so)."""
    prm = SMALL
    drv = Driver(prm, seed=27)
    drv.until_accum()
    drv.feed([2] * 6 + [3] * 4)
    drv.run(16)
    drv.model.flip(0, 3, 1 << 0)
    swap_now(drv)
    planted = []
    while drv.model.state != ACCUM:
        stage = drv.model.ro_y
        if stage is not None and stage.idx in (HDR_WORDS + 2, HDR_WORDS + 3):
            drv.model.upset_ro_raw(1 << 6)
            planted.append(stage.idx)
        drv.one()
    assert planted == [HDR_WORDS + 2, HDR_WORDS + 3]
    first = drv.model.readouts[0]
    # The flag and out_last are 0 while out_valid is low (Ports).
    assert all(out["out_uncorr"] == out["out_last"] == 0 for out in drv.trace
               if not out["out_valid"])
    assert sum(out["out_uncorr"] for out in drv.trace) >= 1
    assert first[HDR_WORDS + 2] == (6, 0, 0)
    assert first[HDR_WORDS + 3] == ((4 ^ 1 ^ 1 << 6) & 0xFF, 1, 0)
    swap_now(drv)
    drv.until_accum()
    second = header_fields([word for word, _, _ in drv.model.readouts[1]])
    assert (second["ro_corr"], second["ro_uncorr"]) == (1, 1)
