"""Event streams for the spec_hist benches: each source gives, cycle by cycle, the value offered
on the event input or None for a gap. Values are chosen for a target bin through the bin
mapping bin = (value - bin_offset) >> bin_shift, so a stream's bin sequence is exact."""

import random


class Mapping:
    """The bin mapping of one configuration (offset, shift) at VALUE_W and NUM_BINS."""

    def __init__(self, value_w, num_bins, offset=0, shift=0):
        self.value_w = value_w
        self.num_bins = num_bins
        self.offset = offset
        self.shift = shift
        self.value_max = (1 << value_w) - 1
        if not 0 <= offset <= self.value_max:
            raise ValueError(f"offset {offset} outside VALUE_W {value_w}")

    def classify(self, value):
        """("under", None), ("over", None) or ("bin", bin) for one value."""
        if value < self.offset:
            return "under", None
        bin_index = (value - self.offset) >> self.shift
        if bin_index >= self.num_bins:
            return "over", None
        return "bin", bin_index

    def bins_reachable(self):
        """Bins that some value of VALUE_W bits maps to."""
        top = (self.value_max - self.offset) >> self.shift
        return min(self.num_bins, top + 1)

    def value_for_bin(self, bin_index, rng):
        """A random value that maps to bin_index (any of its 2**shift values)."""
        if not 0 <= bin_index < self.bins_reachable():
            raise ValueError(f"bin {bin_index} not reachable at offset {self.offset} "
                             f"shift {self.shift}")
        low = self.offset + (bin_index << self.shift)
        high = min(low + (1 << self.shift) - 1, self.value_max)
        return rng.randint(low, high)

    def underflow_value(self, rng):
        if self.offset == 0:
            raise ValueError("no value below offset 0")
        return rng.randrange(self.offset)

    def overflow_value(self, rng):
        first = self.offset + (self.num_bins << self.shift)
        if first > self.value_max:
            raise ValueError("no value above the last bin")
        return rng.randint(first, self.value_max)


class Source:
    """A stream of bins (or "under"/"over") turned into values, with random gaps.

    bins: an iterator of bin indices, "under" or "over"; gap_prob: chance of an idle cycle before
    each event; the source ends when bins does (then offers None)."""

    def __init__(self, mapping, bins, rng, gap_prob=0.0, max_gap=1):
        self.mapping = mapping
        self.bins = iter(bins)
        self.rng = rng
        self.gap_prob = gap_prob
        self.max_gap = max_gap
        self.gap_left = 0
        self.pending = None
        self.done = False
        self.offered = 0

    def _next_target(self):
        try:
            return next(self.bins)
        except StopIteration:
            self.done = True
            return None

    def value_of(self, target):
        if target == "under":
            return self.mapping.underflow_value(self.rng)
        if target == "over":
            return self.mapping.overflow_value(self.rng)
        return self.mapping.value_for_bin(target, self.rng)

    def peek(self):
        """The value offered this cycle, or None for a gap; the same until take()."""
        if self.done:
            return None
        if self.pending is None:
            if self.gap_left == 0 and self.gap_prob and self.rng.random() < self.gap_prob:
                self.gap_left = self.rng.randint(1, self.max_gap)
            if self.gap_left:
                return None
            target = self._next_target()
            if target is None:
                return None
            self.pending = self.value_of(target)
        return self.pending

    def idle_cycle(self):
        """A cycle passed with nothing taken: counts down a gap."""
        if self.pending is None and self.gap_left:
            self.gap_left -= 1

    def take(self):
        value = self.pending
        self.pending = None
        self.offered += 1
        return value


# ---------------------------------------------------------------- bin sequences
def uniform_bins(rng, num_bins, count):
    for _ in range(count):
        yield rng.randrange(num_bins)


def uniform_values(rng, mapping, count):
    """Every value of VALUE_W bits equally likely: bins, underflow and overflow by their share."""
    for _ in range(count):
        kind, bin_index = mapping.classify(rng.getrandbits(mapping.value_w))
        yield bin_index if kind == "bin" else kind


def narrow_peak(rng, num_bins, count, center, sigma):
    """A Gaussian line a few bins wide: most events in a handful of bins, many repeats close."""
    for _ in range(count):
        bin_index = int(round(rng.gauss(center, sigma)))
        yield min(max(bin_index, 0), num_bins - 1)


def bursts_on_one_bin(rng, num_bins, count, hot_bin, burst_prob=0.05, burst_max=64):
    """Uniform background with bursts of up to burst_max events on hot_bin."""
    emitted = 0
    while emitted < count:
        if rng.random() < burst_prob:
            length = min(rng.randint(1, burst_max), count - emitted)
            for _ in range(length):
                yield hot_bin
            emitted += length
        else:
            yield rng.randrange(num_bins)
            emitted += 1


def same_bin(bin_index, count):
    for _ in range(count):
        yield bin_index


def repeat_at_distance(rng, num_bins, bin_index, distance, repeats):
    """bin_index on every distance-th event, distinct other bins between (distance 1: the same
    bin back to back)."""
    others = [b for b in range(num_bins) if b != bin_index]
    for _ in range(repeats):
        yield bin_index
        for fill in rng.sample(others, distance - 1):
            yield fill


def every_distance(rng, num_bins, bin_index, max_distance, repeats):
    """repeat_at_distance for every distance from 1 to max_distance in turn."""
    for distance in range(1, max_distance + 1):
        yield from repeat_at_distance(rng, num_bins, bin_index, distance, repeats)


def all_bins(num_bins, order=None):
    """Every bin once, in order or in the order given."""
    yield from (order if order is not None else range(num_bins))


def pairs_at_distance(rng, num_bins, max_distance, count):
    """Random bins, each repeated after a random distance up to max_distance: dense hazards."""
    window = []
    for _ in range(count):
        if window and rng.random() < 0.6:
            distance = rng.randint(1, min(max_distance, len(window)))
            bin_index = window[-distance]
        else:
            bin_index = rng.randrange(num_bins)
        window.append(bin_index)
        window = window[-max_distance:]
        yield bin_index


def make_rng(seed):
    return random.Random(seed)
