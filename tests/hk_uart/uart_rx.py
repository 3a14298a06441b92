"""UART receiver model of the hk_uart benches, independent of the design: fed one line sample per
clock cycle, it finds each start bit's falling edge, samples every bit at its nominal centre from
that edge, checks the start, parity and stop bits, and measures the length of every bit whose two
edges are transitions of the line."""

from dataclasses import dataclass, field

DATA_BITS = 8
PARITIES = ("none", "even", "odd")
# A transition further than this fraction of a bit from a nominal bit boundary is a glitch,
# unless the receiver is given a tolerance in cycles.
BOUNDARY_TOLERANCE = 0.25


@dataclass(frozen=True)
class LineFormat:
    """Character format: 8 data bits LSB first, parity none/even/odd, one or two stop bits."""

    parity: str = "none"
    stop_bits: int = 1

    def __post_init__(self):
        assert self.parity in PARITIES, self.parity
        assert self.stop_bits in (1, 2), self.stop_bits

    @property
    def parity_bits(self):
        return 0 if self.parity == "none" else 1

    @property
    def bits_per_char(self):
        """Start, data, parity and stop bits."""
        return 1 + DATA_BITS + self.parity_bits + self.stop_bits

    def parity_bit(self, value):
        ones = bin(value).count("1") & 1
        return ones if self.parity == "even" else ones ^ 1

    def levels(self, value):
        """The line level of every bit of one character, start bit first."""
        bits = [0] + [(value >> index) & 1 for index in range(DATA_BITS)]
        if self.parity_bits:
            bits.append(self.parity_bit(value))
        return bits + [1] * self.stop_bits


@dataclass
class Character:
    value: int
    start: int                      # cycle of the start bit's first low sample
    errors: list = field(default_factory=list)
    # (bit index of a boundary, cycle of the first sample after it): the start edge at index 0,
    # every transition inside the character, and the next start edge if it follows the last stop
    # bit at once.
    boundaries: list = field(default_factory=list)

    def bit_lengths(self):
        """{bit index: length in cycles} of every bit with a transition at both its edges."""
        return {first: end - begin
                for (first, begin), (last, end) in zip(self.boundaries, self.boundaries[1:])
                if last == first + 1}


class UartReceiver:
    """Decodes a line sampled once per cycle. bit_cycles: the nominal bit length in cycles
    (clock frequency / baud rate), which places the sampling points; it may be fractional."""

    def __init__(self, line_format, bit_cycles, tolerance_cycles=None):
        self.format = line_format
        self.bit_cycles = float(bit_cycles)
        # How far from its nominal place, counted from the character's start edge, a
        # transition may be.
        self.tolerance = (BOUNDARY_TOLERANCE * self.bit_cycles if tolerance_cycles is None
                          else tolerance_cycles)
        self.characters = []
        self.errors = []                # errors outside any character (unknown levels)
        self.level = None
        self.current = None             # the character being received
        self.sample_points = []         # cycles at which the current character's bits are sampled
        self.samples = []

    @property
    def busy(self):
        return self.current is not None

    def sample(self, cycle, level):
        """The line's level in this cycle (0, 1, or None for an unknown value)."""
        previous, self.level = self.level, level
        if level not in (0, 1):
            self.errors.append(f"cycle {cycle}: line level unknown ({level!r})")
            self.level = None
        elif self.current is None:
            if previous == 1 and level == 0:
                self.begin(cycle)
        elif previous is not None and level != previous:
            self.transition(cycle)
        if self.current is not None and cycle >= self.sample_points[len(self.samples)]:
            self.samples.append(level)
            if len(self.samples) == len(self.sample_points):
                self.finish()

    def replay(self, changes, end):
        """Feeds a line given by its changes: (cycle, level) pairs in cycle order, the level
        holding from that cycle to the next pair's (the last to cycle end, exclusive). Samples
        only the cycles that matter (each change and each sampling point), which is the same as
        sampling every cycle."""
        for number, (cycle, level) in enumerate(changes):
            stop = changes[number + 1][0] if number + 1 < len(changes) else end
            assert cycle < stop, "changes out of order"
            self.sample(cycle, level)
            while self.current is not None:
                point = self.sample_points[len(self.samples)]
                if point >= stop:
                    break
                self.sample(max(point, cycle + 1), level)

    def begin(self, cycle):
        # A start edge right after the last stop bit is also the end boundary of that character.
        if self.characters:
            last = self.characters[-1]
            span = self.format.bits_per_char
            if abs(cycle - last.start - span * self.bit_cycles) <= self.tolerance:
                last.boundaries.append((span, cycle))
        self.current = Character(value=None, start=cycle, boundaries=[(0, cycle)])
        self.sample_points = [cycle + int((index + 0.5) * self.bit_cycles)
                              for index in range(self.format.bits_per_char)]
        self.samples = []

    def transition(self, cycle):
        position = (cycle - self.current.start) / self.bit_cycles
        index = round(position)
        if abs(cycle - self.current.start - index * self.bit_cycles) > self.tolerance:
            self.current.errors.append(
                f"cycle {cycle}: transition {position:.3f} bits after the start edge, off a bit "
                "boundary")
        else:
            self.current.boundaries.append((index, cycle))

    def finish(self):
        char, fmt, samples = self.current, self.format, self.samples
        if None in samples:
            char.errors.append("line level unknown at a sampling point")
            samples = [1 if bit is None else bit for bit in samples]
        if samples[0] != 0:
            char.errors.append("start bit not low at its centre")
        value = sum(bit << index for index, bit in enumerate(samples[1:1 + DATA_BITS]))
        char.value = value
        if fmt.parity_bits and samples[1 + DATA_BITS] != fmt.parity_bit(value):
            char.errors.append(f"{fmt.parity} parity bit wrong for {value:#04x}")
        for number, bit in enumerate(samples[len(samples) - fmt.stop_bits:], 1):
            if bit != 1:
                char.errors.append(f"stop bit {number} not high at its centre")
        self.characters.append(char)
        self.current = None

    # ------------------------------------------------------------------ results
    def values(self):
        return [char.value for char in self.characters]

    def all_errors(self):
        return self.errors + [f"character {number} (start at cycle {char.start}): {error}"
                              for number, char in enumerate(self.characters)
                              for error in char.errors]

    def bit_lengths(self):
        """Length in cycles of every measured bit, in the order received."""
        lengths = []
        for char in self.characters:
            lengths.extend(char.bit_lengths().values())
        return lengths

    def measured_bit_cycles(self, characters=None):
        """The mean bit length measured over characters sent back to back: the least-squares
        slope of every observed boundary's cycle against its bit index counted from the first
        character's start edge, the index taken from the nominal bit length. A gap between two
        characters (any idle time after the stop bits) starts a new run; the slope is fitted
        over all runs together, each run with its own origin."""
        characters = self.characters if characters is None else characters
        span = self.format.bits_per_char
        runs = []
        for char in characters:
            if runs:
                first = runs[-1][0]
                index = round((char.start - first.start) / self.bit_cycles)
                if index == span * len(runs[-1]):
                    runs[-1].append(char)
                    continue
            runs.append([char])
        numerator = denominator = 0.0
        for run in runs:
            points = [(span * offset + index, cycle - run[0].start)
                      for offset, char in enumerate(run) for index, cycle in char.boundaries]
            numerator += sum(index * cycles for index, cycles in points)
            denominator += sum(index * index for index, _ in points)
        assert denominator > 0, "no bit boundary after a start edge: nothing to measure"
        return numerator / denominator

    def gaps(self):
        """Idle cycles between the end of each character's last stop bit, measured at the
        nominal bit length, and the next start edge."""
        span = self.format.bits_per_char
        return [after.start - before.start - span * self.bit_cycles
                for before, after in zip(self.characters, self.characters[1:])]


def line_levels(values, line_format, bit_lengths, idle_before=3, gap=0, idle_after=3):
    """A reference transmitter for testing the receiver: one level per cycle for the characters
    (each bit as long as the next value bit_lengths yields), idle high around and between them."""
    levels = [1] * idle_before
    lengths = iter(bit_lengths)
    for value in values:
        for bit in line_format.levels(value):
            levels.extend([bit] * next(lengths))
        levels.extend([1] * gap)
    return levels + [1] * idle_after


def accumulator_lengths(divisor_sixteenths):
    """Bit lengths of a fractional accumulator adding divisor_sixteenths / 16 cycles per bit:
    each bit ends at the cycle where the accumulated position passes a whole cycle."""
    position = 0
    while True:
        start = position // 16
        position += divisor_sixteenths
        yield position // 16 - start
