"""The bench's own parts without a simulator: the 1R1W SRAM model (one-cycle read, both ports
in one cycle, read-write collisions, upsets at a chosen cycle and word) and the event streams
(the bin mapping, exact bin sequences, the distances between repeats)."""

import random

import pytest

from spec_hist import sh_stim
from spec_hist.sh_sram import COLLISION_NEW, COLLISION_OLD, COLLISION_RANDOM, Sram1r1w


def test_sram_read_next_cycle_and_write():
    sram = Sram1r1w(16, 30, seed=1, init="zero")
    sram.clock(0, 0, 0, 1, 5, 0x1234)
    assert sram.clock(1, 1, 5, 0, 0, 0) == 0x1234
    assert sram.words[5] == 0x1234
    # Read and write of different words in one cycle.
    assert sram.clock(2, 1, 5, 1, 6, 0x55) == 0x1234
    assert sram.words[6] == 0x55
    assert (sram.reads, sram.writes) == (2, 2)


def test_sram_idle_read_port_gives_random_bits():
    sram = Sram1r1w(16, 30, seed=2, init="zero")
    seen = {sram.clock(cycle, 0, 0, 0, 0, 0) for cycle in range(20)}
    assert len(seen) > 10


@pytest.mark.parametrize("mode, expected", [(COLLISION_OLD, 0x11), (COLLISION_NEW, 0x22)])
def test_sram_collision(mode, expected):
    sram = Sram1r1w(4, 30, seed=3, init="zero", collision=mode)
    sram.clock(0, 0, 0, 1, 2, 0x11)
    assert sram.clock(1, 1, 2, 1, 2, 0x22) == expected
    assert sram.words[2] == 0x22 and sram.collisions == [(1, 2)]


def test_sram_collision_random():
    sram = Sram1r1w(4, 30, seed=4, init="zero", collision=COLLISION_RANDOM)
    values = set()
    for cycle in range(10):
        values.add(sram.clock(cycle, 1, 1, 1, 1, 0x7))
    assert len(values) > 5


def test_sram_flip_before_access():
    sram = Sram1r1w(8, 30, seed=5, init="zero")
    sram.flip_at(3, 4, [0, 29])
    for cycle in range(3):
        assert sram.clock(cycle, 1, 4, 0, 0, 0) == 0
    assert sram.clock(3, 1, 4, 0, 0, 0) == (1 | 1 << 29)
    assert sram.upsets_done == [(3, 4, 1 | 1 << 29)]
    # A write in the cycle of a flip overwrites it.
    sram.flip_at(4, 4, [1])
    sram.clock(4, 0, 0, 1, 4, 0x100)
    assert sram.words[4] == 0x100
    with pytest.raises(ValueError):
        sram.flip_at(5, 4, [30])
    with pytest.raises(ValueError):
        sram.flip_at(5, 4, [3, 3])


def test_sram_power_up_random():
    sram = Sram1r1w(64, 30, seed=6)
    assert len(set(sram.words)) > 50 and all(0 <= word < 1 << 30 for word in sram.words)


def test_mapping_classify():
    mapping = sh_stim.Mapping(16, 1024, offset=100, shift=2)
    assert mapping.classify(99) == ("under", None)
    assert mapping.classify(100) == ("bin", 0)
    assert mapping.classify(103) == ("bin", 0)
    assert mapping.classify(104) == ("bin", 1)
    assert mapping.classify(100 + 4 * 1023 + 3) == ("bin", 1023)
    assert mapping.classify(100 + 4 * 1024) == ("over", None)
    rng = random.Random(7)
    for bin_index in (0, 1, 517, 1023):
        for _ in range(20):
            assert mapping.classify(mapping.value_for_bin(bin_index, rng)) == ("bin", bin_index)
    assert mapping.classify(mapping.underflow_value(rng))[0] == "under"
    assert mapping.classify(mapping.overflow_value(rng))[0] == "over"


def test_mapping_limits():
    # The largest shift: every value in bin 0.
    mapping = sh_stim.Mapping(16, 1024, offset=0, shift=15)
    assert mapping.bins_reachable() == 2
    # The largest offset: only the top value is in a bin.
    mapping = sh_stim.Mapping(16, 1024, offset=0xFFFF, shift=0)
    assert mapping.bins_reachable() == 1
    assert mapping.classify(0xFFFF) == ("bin", 0)
    with pytest.raises(ValueError):
        mapping.overflow_value(random.Random(1))


def test_repeat_at_distance():
    rng = random.Random(8)
    for distance in range(1, 12):
        sequence = list(sh_stim.repeat_at_distance(rng, 64, 9, distance, 5))
        positions = [index for index, value in enumerate(sequence) if value == 9]
        assert positions == [distance * k for k in range(5)]


def test_source_gaps_keep_the_sequence():
    mapping = sh_stim.Mapping(16, 1024)
    rng = random.Random(9)
    source = sh_stim.Source(mapping, list(range(50)), rng, gap_prob=0.3, max_gap=3)
    taken = []
    idle = 0
    while not source.done or source.pending is not None:
        value = source.peek()
        if value is None:
            source.idle_cycle()
            idle += 1
            if source.done:
                break
            continue
        taken.append(mapping.classify(source.take())[1])
    assert taken == list(range(50)) and idle > 5


def test_bursts_and_peak():
    rng = random.Random(10)
    bins = list(sh_stim.bursts_on_one_bin(rng, 1024, 2000, 77))
    assert len(bins) == 2000 and bins.count(77) > 100
    peak = list(sh_stim.narrow_peak(rng, 1024, 2000, 500, 2.0))
    assert all(490 <= b <= 510 for b in peak)
