"""The isqrt model against the specification's own examples: the worked example of the
Algorithm section, the recurrence against math.isqrt, the latency table, and the cycle-accurate
model against the Handshake section's back-pressure diagram and the Latency section's
throughput."""

import math
import random

import pytest

from isqrt.sq_model import (BACK_PRESSURE_DIAGRAM, Item, Params, SlotModel, corner_values,
                            expected, non_restoring, random_values)


def test_worked_example():
    params = Params(radicand_w=8)
    root, remainder, rows = non_restoring(99, params)
    assert (root, remainder) == (9, 18)
    # (p_j, R_(j-1), operand, R_j, Q_j); a subtraction is a negative operand.
    assert rows == [(1, 0, -1, 0, 1), (2, 0, -5, -3, 2), (0, -3, 11, -1, 4), (3, -1, 19, 18, 9)]
    root, remainder, rows = non_restoring(200, params)
    assert (rows[-1][3], rows[-1][4]) == (-25, 14)
    assert (root, remainder) == (14, 4)


@pytest.mark.parametrize("radicand_w, frac_bits", [(8, 0), (8, 3), (10, 1), (12, 4)])
def test_recurrence_every_radicand(radicand_w, frac_bits):
    """The specification's recurrence, sign rule and correction give math.isqrt's result, and
    every partial remainder stays within -(2Q+1) .. 2Q."""
    params = Params(radicand_w=radicand_w, frac_bits=frac_bits, bits_per_cycle=1)
    for radicand in range(1 << radicand_w):
        root, remainder, rows = non_restoring(radicand, params)
        assert (root, remainder) == expected(radicand, params), radicand
        assert 0 <= remainder <= 2 * root
        for _, _, _, part_rem, part_root in rows:
            assert -(2 * part_root + 1) <= part_rem <= 2 * part_root, (radicand, rows)


@pytest.mark.parametrize("radicand_w, frac_bits", [(32, 0), (32, 4), (64, 0), (64, 4)])
def test_recurrence_random_and_corners(radicand_w, frac_bits):
    params = Params(radicand_w=radicand_w, frac_bits=frac_bits, bits_per_cycle=1)
    values = corner_values(params) + random_values(params, random.Random(radicand_w), 2000)
    for radicand in values:
        assert non_restoring(radicand, params)[:2] == expected(radicand, params), radicand


def test_expected_fraction_bits():
    root, remainder = expected(2, Params(radicand_w=16, frac_bits=4))
    assert root == math.isqrt(2 * 256) == 22 and remainder == 512 - 22 * 22


# The specification's latency table: RADICAND_W, FRAC_BITS, ROOT_W, then B = 1, 2, 4.
LATENCY_TABLE = [(16, 0, 8, 9, 5, 3), (16, 4, 12, 13, 7, 4), (32, 0, 16, 17, 9, 5),
                 (32, 4, 20, 21, 11, 6), (64, 0, 32, 33, 17, 9), (64, 4, 36, 37, 19, 10)]


@pytest.mark.parametrize("row", LATENCY_TABLE,
                         ids=[f"w{row[0]}_f{row[1]}" for row in LATENCY_TABLE])
def test_latency_table(row):
    radicand_w, frac_bits, root_w, *latencies = row
    for bits_per_cycle, latency in zip((1, 2, 4), latencies):
        params = Params(radicand_w=radicand_w, frac_bits=frac_bits, bits_per_cycle=bits_per_cycle)
        assert params.root_w == root_w and params.rem_w == root_w + 1
        assert params.latency == latency


def test_corner_values_cover_the_list():
    params = Params(radicand_w=32)
    values = set(corner_values(params))
    assert {0, 1, (1 << 32) - 1} <= values
    assert all(1 << bit in values for bit in range(32))
    for root in (1, 2, 255, 256, 65535):
        assert {root * root - 1, root * root, root * root + 1} & values == \
            {v for v in (root * root - 1, root * root, root * root + 1) if v < 1 << 32}
    assert max(values) < 1 << 32 and min(values) == 0


def test_slot_model_back_pressure_diagram():
    """The Handshake section's example at LATENCY 3, cycle for cycle: in_ready, both stages,
    out_valid, the outputs and the skid entry."""
    params = Params(radicand_w=16, frac_bits=0, bits_per_cycle=4)
    assert params.latency == 3
    items = {name: Item(radicand=index * 1000 + 7, tag=index, seq=index)
             for index, name in enumerate("ABCDEF")}
    rows = BACK_PRESSURE_DIAGRAM
    model = SlotModel(params)
    model.begin(False)
    model.end(False, None, True)
    model.begin(True)
    assert not model.in_ready()
    model.end(True, None, True)                 # the cycle releasing reset
    for cycle in range(len(rows["in_data"])):
        model.begin(True)
        ready = rows["out_ready"][cycle] == "1"
        assert model.in_ready() == (rows["in_ready"][cycle] == "1"), cycle
        stages = "".join(item_name(slot, items) for slot in model.stages)
        assert stages == rows["stage_1"][cycle] + rows["stage_2"][cycle], cycle
        skid = item_name(model.queue[1], items) if len(model.queue) == 2 else "."
        assert skid == rows["skid"][cycle], cycle
        valid, result = model.outputs()
        assert valid == (rows["out_valid"][cycle] == "1"), cycle
        name = rows["out_data"][cycle]
        if name != ".":
            assert result == expected(items[name].radicand, params) + (items[name].tag,), cycle
        else:
            assert result is None, cycle
        model.end(True, items.get(rows["in_data"][cycle]), ready)


def item_name(item, items):
    """The diagram's letter for an item, a dot for none."""
    return next(name for name, known in items.items() if known == item) if item else "."


def test_slot_model_reset():
    """Reset discards what is in flight, in the stages and in the buffer, and holds in_ready low,
    also in the cycle that releases it."""
    params = Params(radicand_w=16, frac_bits=0, bits_per_cycle=4)
    model = SlotModel(params)
    model.begin(True)
    model.end(True, None, True)
    for seq in range(4):
        model.begin(True)
        assert model.in_ready()
        model.end(True, Item(radicand=seq, tag=seq, seq=seq), False)
    model.begin(True)
    assert not model.in_ready() and len(model.queue) == 2
    model.end(True, Item(radicand=7, tag=7, seq=7), False)
    model.begin(False)
    assert not model.in_ready() and model.outputs() == (False, None)
    model.end(False, Item(radicand=9, tag=9, seq=9), True)
    model.begin(True)
    assert not model.in_ready()
    model.end(True, Item(radicand=9, tag=9, seq=9), True)
    for _ in range(params.latency + 2):
        model.begin(True)
        assert model.in_ready() and model.outputs() == (False, None)
        model.end(True, None, True)


def test_slot_model_throughput_after_back_pressure():
    """Offers in every cycle behind a full buffer: once out_ready is high again, in_ready is high
    from the next cycle on and a result is on the outputs in every cycle."""
    params = Params(radicand_w=32)
    model = SlotModel(params)
    model.begin(True)
    model.end(True, None, True)
    seq = 0
    for _ in range(3 * params.latency):
        model.begin(True)
        offer = Item(radicand=seq, tag=seq % 256, seq=seq)
        if model.in_ready():
            seq += 1
        model.end(True, offer, False)
    assert len(model.queue) == 2 and not model.in_ready()
    for cycle in range(4 * params.latency):
        model.begin(True)
        assert model.in_ready() == (cycle > 0), cycle
        assert model.outputs()[0], cycle
        offer = Item(radicand=seq, tag=seq % 256, seq=seq)
        if model.in_ready():
            seq += 1
        model.end(True, offer, True)
