"""Cycle-level reference model of evt_builder, written from its specification: word format,
timestamp, per-cycle rules (select, pack, capture, write), ordering, ring buffer and FIFO.

Cycle n runs from the state at its start; its results are the state of cycle n+1.
"""

TS_W = 44
FINE_W = 14
EPOCH_W = 30
LOST_W = 26
LOST_TOTAL_W = 32
HEIGHT_FIELD_W = 12
LATENCY_MIN = 3
WORDS_PER_CAPTURE_MAX = 4

TYPE_EMPTY = 0
TYPE_HIT = 1
TYPE_EPOCH = 2
TYPE_STATUS = 3
STATUS_LOST = 1

TS_MASK = (1 << TS_W) - 1
LOST_MAX = (1 << LOST_W) - 1
LOST_TOTAL_MAX = (1 << LOST_TOTAL_W) - 1


def latency_max(frame_len, fifo_depth, num_ch):
    """Strobe to wr_req bound of a hit that is not lost (specification, "Latency")."""
    return LATENCY_MIN + frame_len * (fifo_depth + WORDS_PER_CAPTURE_MAX * num_ch - 1)


def epoch_of(stamp):
    return stamp >> FINE_W


def fine_of(stamp):
    return stamp & ((1 << FINE_W) - 1)


def hit_word(channel, stamp, height):
    return (TYPE_HIT << 30) | (channel << 26) | (fine_of(stamp) << 12) | height


def epoch_word(epoch):
    return (TYPE_EPOCH << 30) | epoch


def status_word(count):
    return (TYPE_STATUS << 30) | (STATUS_LOST << 26) | count


def word_type(word):
    return word >> 30


def describe(word):
    """Readable form of a buffer word, for failure messages."""
    kind = word_type(word)
    if kind == TYPE_HIT:
        return (f"hit(ch {(word >> 26) & 0xF}, fine {(word >> 12) & 0x3FFF:#x}, "
                f"height {word & 0xFFF:#x})")
    if kind == TYPE_EPOCH:
        return f"epoch({word & ((1 << EPOCH_W) - 1):#x})"
    if kind == TYPE_STATUS:
        return f"status(code {(word >> 26) & 0xF}, lost {word & LOST_MAX})"
    return f"empty({word:#x})"


def decode_stream(words):
    """Hits (full timestamp, channel, height) and the sum of status counts in a word stream.

    An independent reading of the word format: a hit before any epoch word, a type 00 word or a
    reserved status code is an error."""
    hits = []
    reported_lost = 0
    epoch = None
    for index, word in enumerate(words):
        kind = word_type(word)
        if kind == TYPE_HIT:
            assert epoch is not None, f"word {index}: hit word {describe(word)} before any epoch"
            stamp = (epoch << FINE_W) | ((word >> 12) & ((1 << FINE_W) - 1))
            hits.append((stamp, (word >> 26) & 0xF, word & 0xFFF))
        elif kind == TYPE_EPOCH:
            epoch = word & ((1 << EPOCH_W) - 1)
        elif kind == TYPE_STATUS:
            code = (word >> 26) & 0xF
            count = word & LOST_MAX
            assert code == STATUS_LOST, f"word {index}: reserved status code {code}"
            assert count > 0, f"word {index}: status word with a zero count"
            reported_lost += count
            epoch = None
        else:
            raise AssertionError(f"word {index}: empty word {word:#x} in the stream")
    return hits, reported_lost


class AgeArbiter:
    """Age matrix and round-robin pointer (specification, "Ordering")."""

    def __init__(self, num_ch):
        self.num_ch = num_ch
        self.reset()

    def reset(self):
        self.older = [[False] * self.num_ch for _ in range(self.num_ch)]
        self.rr = 0

    def candidates(self, valid):
        return [i for i in range(self.num_ch) if valid[i]
                and not any(valid[k] and self.older[k][i] for k in range(self.num_ch))]

    def pick(self, valid):
        """Channel picked from the full channels valid[], or None."""
        pool = self.candidates(valid)
        if not pool:
            # No candidate among full channels takes upsets in two replicas: pick among all.
            pool = [i for i in range(self.num_ch) if valid[i]]
        if not pool:
            return None
        return min(pool, key=lambda ch: (ch - self.rr) % self.num_ch)

    def update(self, valid, loads, drain):
        """End of cycle: drain (a channel or None) leaves, loads (channels) capture."""
        stays_full = [valid[i] and i != drain for i in range(self.num_ch)]
        if drain is not None:
            for k in range(self.num_ch):
                self.older[drain][k] = False
                self.older[k][drain] = False
            self.rr = (drain + 1) % self.num_ch
        for j in loads:
            for i in range(self.num_ch):
                if i != j:
                    self.older[i][j] = stays_full[i]
                    self.older[j][i] = False

    def matrix_bits(self):
        """The stored matrix (specification, "Ordering"): the diagonal, always zero, is not
        stored, so older[i][j] is bit i*(NUM_CH-1) + j, less one when j > i."""
        return sum(1 << (i * (self.num_ch - 1) + (j - 1 if j > i else j))
                   for i in range(self.num_ch) for j in range(self.num_ch)
                   if i != j and self.older[i][j])


class Packer:
    """Status, epoch and hit words and the loss counts (specification, "Per-cycle rules" 2, 3)."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.status_open = False
        self.epoch_known = False
        self.known_epoch = 0
        self.pending = 0
        self.lost_total = 0             # every hit lost so far (bookkeeping)
        self.lost_out = 0               # the lost_count register
        self.last_lost = 0              # hits lost in the last cycle, not yet in lost_out

    def choose(self, picked, stamp, fifo_full):
        """The kind of word pushed this cycle: "status", "epoch", "hit" or None."""
        if not picked or fifo_full:
            return None
        if self.pending != 0 and not self.status_open:
            return "status"
        if not self.epoch_known or self.known_epoch != epoch_of(stamp):
            return "epoch"
        return "hit"

    def commit(self, kind, stamp, height, channel, lost_now):
        """End of cycle for the word kind chosen and the hits lost in this cycle; returns the
        word pushed, or None."""
        word = None
        if kind == "status":
            word = status_word(self.pending)
            self.status_open = True
            self.epoch_known = False
            self.pending = min(lost_now, LOST_MAX)
        else:
            self.pending = min(self.pending + lost_now, LOST_MAX)
        if kind == "epoch":
            word = epoch_word(epoch_of(stamp))
            self.epoch_known = True
            self.known_epoch = epoch_of(stamp)
        elif kind == "hit":
            word = hit_word(channel, stamp, height)
            self.status_open = False
        # lost_count shows a loss of cycle n from cycle n+2 (specification, "Per-cycle rules" 3).
        self.lost_out = min(self.lost_out + self.last_lost, LOST_TOTAL_MAX)
        self.last_lost = lost_now
        self.lost_total += lost_now
        return word


class EvtBuilderModel:
    """The whole block. cycle() takes one cycle's inputs and returns the outputs of that cycle;
    with rst_n high it then advances the state to the next cycle."""

    def __init__(self, num_ch=16, ph_w=12, fifo_depth=32, buf_depth=4096, addr_w=12, ts_reset=0):
        self.num_ch = num_ch
        self.ph_w = ph_w
        self.fifo_depth = fifo_depth
        self.buf_depth = buf_depth
        self.addr_w = addr_w
        self.ts_reset = ts_reset
        self.arb = AgeArbiter(num_ch)
        self.packer = Packer()
        self.reset()

    def reset(self):
        self.stamp = self.ts_reset
        self.cap_valid = [False] * self.num_ch
        self.cap_stamp = [0] * self.num_ch
        self.cap_height = [0] * self.num_ch
        self.cap_cycle = [None] * self.num_ch
        self.arb.reset()
        self.packer.reset()
        self.fifo = []
        self.hwm = 0
        self.wr_req = False
        self.wr_ptr = 0
        self.ring_level = 0
        self.cycle_no = None            # cycles since release; the release cycle is -1
        self.events = []                # the last cycle's events, see cycle()

    def outputs(self):
        return {
            "wr_req": int(self.wr_req),
            "wr_addr": self.wr_ptr,
            "wr_data": self.fifo[0] if self.wr_req else None,
            "ring_wr_ptr": self.wr_ptr,
            "ring_level": self.ring_level,
            "lost_count": self.packer.lost_out,
            "fifo_hwm": self.hwm,
            "tmr_err": 0,
        }

    def count(self):
        return len(self.fifo)

    def cycle(self, rst_n, strobes=0, heights=None, wr_gnt=0, rd_ptr=0):
        """strobes: bit c is channel c's strobe; heights: list of NUM_CH heights.

        After the call, self.events holds what happened in the cycle: ("push", word),
        ("lost", channel), ("capture", channel, stamp, height), ("write", addr, word)."""
        if not rst_n:
            self.reset()
            return self.outputs()
        self.cycle_no = -1 if self.cycle_no is None else self.cycle_no + 1
        out = self.outputs()
        heights = heights or [0] * self.num_ch
        events = []
        valid = list(self.cap_valid)
        count = self.count()

        # 1. Select.
        picked = self.arb.pick(valid)
        # 2. Pack, and 3. capture (the packer counts this cycle's losses).
        full = count >= self.fifo_depth
        stamp = self.cap_stamp[picked] if picked is not None else 0
        kind = self.packer.choose(picked is not None, stamp, full)
        drain = picked if kind == "hit" else None
        lost = [c for c in range(self.num_ch) if (strobes >> c) & 1 and valid[c] and c != drain]
        loads = [c for c in range(self.num_ch)
                 if (strobes >> c) & 1 and (not valid[c] or c == drain)]
        word = self.packer.commit(kind, stamp,
                                  self.cap_height[picked] if picked is not None else 0,
                                  picked, len(lost))
        if word is not None:
            events.append(("push", word))
        for channel in lost:
            events.append(("lost", channel))
        self.arb.update(valid, loads, drain)
        if drain is not None:
            self.cap_valid[drain] = False
        for channel in loads:
            self.cap_valid[channel] = True
            self.cap_stamp[channel] = self.stamp
            self.cap_height[channel] = heights[channel] & ((1 << self.ph_w) - 1)
            self.cap_cycle[channel] = self.cycle_no
            events.append(("capture", channel, self.stamp, self.cap_height[channel]))

        # 4. Write.
        accepted = self.wr_req and wr_gnt
        old_ptr = self.wr_ptr
        if accepted:
            events.append(("write", self.wr_ptr, self.fifo[0]))
            self.fifo.pop(0)
            self.wr_ptr = (self.wr_ptr + 1) % self.buf_depth
        next_ptr = self.wr_ptr
        space = rd_ptr < self.buf_depth and (next_ptr + 1) % self.buf_depth != rd_ptr
        if self.wr_req and not wr_gnt:
            pass
        else:
            self.wr_req = (count - int(bool(accepted))) >= 1 and space
        level = old_ptr - rd_ptr
        if level < 0:
            level = old_ptr + self.buf_depth - rd_ptr
        self.ring_level = level % (1 << self.addr_w)

        # FIFO and high-water mark.
        self.hwm = max(self.hwm, count)
        if word is not None:
            self.fifo.append(word)
        self.stamp = (self.stamp + 1) & TS_MASK
        self.events = events
        return out
