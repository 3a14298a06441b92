"""Reference model of isqrt, from its specification: results from Python's math.isqrt, the
latency formula, the non-restoring recurrence of the Algorithm section, and the cycle-accurate
model of the Handshake and Reset sections: stage slots and a two-result output buffer."""

import math
from dataclasses import dataclass


@dataclass(frozen=True)
class Params:
    radicand_w: int = 32
    frac_bits: int = 0
    bits_per_cycle: int = 2
    tag_w: int = 8

    @property
    def root_w(self):
        return self.radicand_w // 2 + self.frac_bits

    @property
    def rem_w(self):
        return self.root_w + 1

    @property
    def num_stages(self):
        return self.root_w // self.bits_per_cycle

    @property
    def latency(self):
        return self.num_stages + 1

    @property
    def max_radicand(self):
        return (1 << self.radicand_w) - 1

    def verilog(self):
        return {"RADICAND_W": self.radicand_w, "FRAC_BITS": self.frac_bits,
                "BITS_PER_CYCLE": self.bits_per_cycle, "TAG_W": self.tag_w}


def expected(radicand, params):
    """(root, remainder) of the scaled radicand x * 4**FRAC_BITS."""
    scaled = radicand << (2 * params.frac_bits)
    root = math.isqrt(scaled)
    return root, scaled - root * root


def non_restoring(radicand, params):
    """The specification's recurrence, one row (p_j, R_(j-1), operand, R_j, Q_j) per iteration
    (operand negative for a subtraction), then the root and the corrected remainder."""
    num_pairs = params.root_w
    scaled = radicand << (2 * params.frac_bits)
    part_rem, part_root, rows = 0, 0, []
    for index in range(1, num_pairs + 1):
        pair = (scaled >> (2 * (num_pairs - index))) & 0b11
        if part_rem >= 0:
            operand = -(4 * part_root + 1)
        else:
            operand = 4 * part_root + 3
        new_rem = 4 * part_rem + pair + operand
        part_root = 2 * part_root + (1 if new_rem >= 0 else 0)
        rows.append((pair, part_rem, operand, new_rem, part_root))
        part_rem = new_rem
    remainder = part_rem if part_rem >= 0 else part_rem + 2 * part_root + 1
    return part_root, remainder, rows


@dataclass(frozen=True)
class Item:
    """One radicand with its tag and the bench's sequence number."""
    radicand: int
    tag: int
    seq: int


class SlotModel:
    """The pipeline as NUM_STAGES stage slots followed by the output buffer, a queue of at most
    two results whose head is on the outputs (the specification's cycle-accurate rule). The
    stages shift as a whole when advance, the ready flop, is high: high exactly when the queue
    holds fewer than two results, low in reset and in the cycle that releases it. One call to
    begin() and end() per cycle."""

    def __init__(self, params):
        self.params = params
        self.stages = [None] * params.num_stages
        self.queue = []
        self.ready = False
        self.last_result = None

    def begin(self, rst_n):
        """Start of a cycle: reset clears the valid bits, the buffer and the ready flop at once;
        the data registers keep their values, but nothing may be read from them until the next
        result."""
        if not rst_n:
            self.stages = [None] * self.params.num_stages
            self.queue = []
            self.ready = False
            self.last_result = None

    @property
    def out_item(self):
        return self.queue[0] if self.queue else None

    def in_ready(self):
        """in_ready, which is also the stages' advance: a flop, independent of this cycle's
        out_ready and in_valid."""
        return self.ready

    def outputs(self):
        """(out_valid, (root, rem, tag) or None when undefined)."""
        if not self.queue:
            return False, self.last_result
        root, rem = expected(self.queue[0].radicand, self.params)
        return True, (root, rem, self.queue[0].tag)

    def end(self, rst_n, in_item, out_ready):
        """The rising edge that ends the cycle; in_item is the offer (None for no in_valid).
        Returns the item that left the last stage into the buffer, or None."""
        if not rst_n:
            return None
        leaving = None
        if self.queue and out_ready:
            self.queue.pop(0)
        if self.ready:
            leaving = self.stages[-1]
            if leaving is not None:
                self.queue.append(leaving)
            self.stages = [in_item] + self.stages[:-1]
        assert len(self.queue) <= 2, "the model's buffer overflowed"
        if self.queue:
            root, rem = expected(self.queue[0].radicand, self.params)
            self.last_result = (root, rem, self.queue[0].tag)
        self.ready = len(self.queue) < 2
        return leaving


# The Handshake section's back-pressure example at LATENCY 3, row by row: a dot is a bubble or
# an empty entry; the out data row shows the held result where the diagram has it in
# parentheses (cycle 13).
BACK_PRESSURE_DIAGRAM = {
    "in_data":   "AB.CDEFFF.....",
    "in_ready":  "11111100110111",
    "stage_1":   ".AB.CDEEEF....",
    "stage_2":   "..AB.CDDDEFF..",
    "out_valid": "00011111111110",
    "out_data":  "...ABBBBCDDEFF",
    "skid":      "......CC..E...",
    "out_ready": "11110001101111",
}



def corner_values(params):
    """0, 1, the maximum, every power of two, and squares, squares - 1 and squares + 1 of roots
    at the ends of the range and around every power of two, all within the radicand's range."""
    top = params.max_radicand
    max_root = math.isqrt(top)
    values = {0, 1, top}
    values.update(1 << bit for bit in range(params.radicand_w))
    roots = {1, 2, 3, max_root, max_root - 1}
    for bit in range(params.radicand_w // 2 + 1):
        roots.update(((1 << bit) - 1, 1 << bit, (1 << bit) + 1))
    for root in roots:
        square = root * root
        values.update(v for v in (square - 1, square, square + 1) if 0 <= v <= top)
    return sorted(values)


def random_values(params, rng, count):
    """Uniform over the full range for half of them, else of a random bit length, so that small
    roots and every root width get exercised."""
    values = []
    for _ in range(count):
        if rng.random() < 0.5:
            values.append(rng.getrandbits(params.radicand_w))
        else:
            values.append(rng.getrandbits(rng.randint(1, params.radicand_w)))
    return values
