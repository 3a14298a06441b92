"""The evt_builder model against the specification's own worked figures: word formats, the
latency of an isolated hit, the words of a loss, the latency bound at nibble_scrub's defaults,
the ring's one free word."""

from evt_builder.eb_model import (LATENCY_MIN, TYPE_EPOCH, TYPE_HIT, TYPE_STATUS,
                                  EvtBuilderModel, decode_stream, epoch_word, hit_word,
                                  latency_max, status_word, word_type)

FRAME_LEN = 4


def run(model, cycles, hits=None, rd_ptr=lambda m: 0, frame_len=FRAME_LEN):
    """Cycles of the model with a grant in every write slot; returns (first-offer cycle, word) of
    every word offered and the events of every cycle."""
    hits = hits or {}
    offered = []
    previous = None
    for cycle in range(-1, cycles):
        strobes = sum(1 << ch for ch in hits.get(cycle, {}))
        heights = [hits.get(cycle, {}).get(ch, 0) for ch in range(model.num_ch)]
        req = model.wr_req
        gnt = int(req and cycle >= 0 and cycle % frame_len == 0)
        out = model.cycle(1, strobes, heights, gnt, rd_ptr(model))
        if out["wr_req"] and out["wr_data"] != previous:
            offered.append((cycle, out["wr_data"]))
        previous = out["wr_data"] if out["wr_req"] and not gnt else None
    return offered


def fresh(**kwargs):
    model = EvtBuilderModel(**kwargs)
    model.cycle(0)
    return model


def test_word_formats():
    assert hit_word(0xA, 0x3FFF, 0xFFF) == 0x6BFFFFFF
    assert epoch_word(0x3FFFFFFF) == 0xBFFFFFFF
    assert status_word(5) == 0xC4000005
    hits, lost = decode_stream([epoch_word(2), hit_word(1, (2 << 14) | 7, 9), status_word(3)])
    assert hits == [((2 << 14) | 7, 1, 9)] and lost == 3


def test_isolated_hit_latency():
    model = fresh()
    offered = run(model, 200, {10: {3: 0x55}, 100: {4: 0x66}})
    kinds = [word_type(word) for _, word in offered]
    assert kinds == [TYPE_EPOCH, TYPE_HIT, TYPE_HIT]
    assert offered[0][0] == 10 + 3                     # the epoch word at n+3
    assert offered[1][0] <= 10 + FRAME_LEN + 3         # its hit after the epoch word's grant
    assert offered[2][0] == 100 + LATENCY_MIN


def test_loss_puts_status_epoch_hit():
    model = fresh()
    # The second strobe finds channel 2 full while its epoch word is pushed: the status word
    # goes in before the hit, then the epoch word again (a status word makes it unknown).
    offered = run(model, 100, {10: {2: 1}, 11: {2: 2}, 40: {5: 3}})
    kinds = [word_type(word) for _, word in offered]
    assert kinds == [TYPE_EPOCH, TYPE_STATUS, TYPE_EPOCH, TYPE_HIT, TYPE_HIT]
    assert offered[1][1] == status_word(1)
    assert model.packer.lost_out == 1


def test_latency_bound_defaults():
    assert latency_max(4, 32, 16) == 383


def test_ring_keeps_one_word_free():
    model = fresh(buf_depth=8, addr_w=3)
    run(model, 200, {c: {c % 16: 0} for c in range(0, 120, 4)})
    assert model.wr_ptr == 7 and model.ring_level == 7
