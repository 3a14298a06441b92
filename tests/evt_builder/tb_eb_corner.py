"""evt_builder corner tests against EvtBuilderModel: the pending lost-hit count and the lost-hit
total saturating (from counts added in a forced state), a reset with every kind of state
pending, a readout pointer out of the ring with the checkers bound, readout pointer moves that
the checker must flag, and single upsets in the unprotected registers with the effect the
specification's table gives."""

import cocotb
from cocotb.triggers import ReadWrite

from evt_builder.eb_bench import Bench
from evt_builder.eb_force import add_losses
from evt_builder.eb_model import (FINE_W, LOST_MAX, LOST_TOTAL_MAX, TYPE_EPOCH, TYPE_HIT,
                                  TYPE_STATUS, decode_stream, word_type)
from evt_builder.tb_eb_block import random_hits

CAPTURE_W = 44 + 12                     # capture_t: {time_stamp[43:0], height[11:0]}
HEIGHT_FIELD_W = 12
TYPE_LOW_BIT = 30


def pushed(bench, kind=None):
    """Words the model pushed in the last cycle, of one type if given."""
    return [event[1] for event in bench.model.events
            if event[0] == "push" and (kind is None or word_type(event[1]) == kind)]


def lost_in_last_cycle(bench):
    return sum(1 for event in bench.model.events if event[0] == "lost")


def status_counts(words):
    return [word & LOST_MAX for word in words if word_type(word) == TYPE_STATUS]


async def fill_fifo_grants_held(bench):
    """Grants held off; isolated hits until the FIFO holds FIFO_DEPTH words and no capture
    waits (the burst target's set-up)."""
    bench.grants.stalled = True
    channel = 0
    while bench.model.count() < bench.fifo_depth:
        bench.hit_at(bench.spec_cycle + 1, channel % bench.num_ch)
        channel += 1
        await bench.run(3)
    await bench.run(4)
    assert bench.model.count() == bench.fifo_depth and not any(bench.model.cap_valid)


async def first_hit(bench):
    """One hit, written: the epoch is known afterwards."""
    bench.hit_at(2, 0)
    await bench.run(10)
    await bench.drain(flush_hit=False)
    assert len(bench.written) == 2


async def run_until_no_push(bench, limit=50):
    await bench.run_until(lambda: not pushed(bench), limit)


@cocotb.test()
async def test_pending_count_saturates(dut):
    """Pending count loaded to 2**26-4 while two captures wait behind a full FIFO, then eight
    hits lost: the count saturates, the status word carries 2**26-1 and lost_count still counts
    every hit; the count then restarts from the hits lost in the status word's cycle, which the
    next status word reports exactly."""
    bench = Bench(dut, seed=71)
    await bench.start()
    await first_hit(bench)
    await fill_fifo_grants_held(bench)
    bench.hit_at(bench.spec_cycle + 1, 0)
    bench.hit_at(bench.spec_cycle + 1, 1)
    await bench.run(4)
    assert bench.model.cap_valid[0] and bench.model.cap_valid[1]
    await run_until_no_push(bench)
    assert bench.model.packer.pending == 0 and bench.lost == 0
    add_losses(dut.u_packer, bench.model.packer, bench.num_ch, bench.tmr,
               pending_add=LOST_MAX - 3)
    for offset in range(1, 5):
        bench.hit_at(bench.spec_cycle + offset, 0)
        bench.hit_at(bench.spec_cycle + offset, 1)
    await bench.run(8)
    assert bench.lost == 8, bench.lost
    assert bench.model.packer.pending == LOST_MAX
    assert int(dut.lost_count.value) == 8, "lost_count must count every lost hit"

    # Grants back: the status word goes out when the FIFO has room; both full channels strobe
    # until two cycles after it, so hits are lost in its cycle and while it is open.
    bench.grants.stalled = False
    status_cycle = None
    earlier_losses = 0
    later_losses = 0
    for _ in range(40 * bench.frame_len):
        if status_cycle is None or bench.spec_cycle < status_cycle + 2:
            bench.hit_at(bench.spec_cycle + 1, 0)
            bench.hit_at(bench.spec_cycle + 1, 1)
        await bench.run(1)
        if status_cycle is None and pushed(bench, TYPE_STATUS):
            status_cycle = bench.spec_cycle
            assert status_counts(pushed(bench)) == [LOST_MAX]
        if status_cycle is None:
            earlier_losses += lost_in_last_cycle(bench)
        else:
            later_losses += lost_in_last_cycle(bench)
        if status_cycle is not None and bench.spec_cycle > status_cycle + 2:
            break
    assert status_cycle is not None, "no status word pushed after the FIFO drained"
    assert later_losses > 0
    await bench.drain(flush_hit=True)
    counts = status_counts(bench.readout.words)
    hits, reported = decode_stream(bench.readout.words)
    dut._log.info("status counts read back: %s; %d hits lost after the saturated status word",
                  counts, later_losses)
    assert counts[0] == LOST_MAX
    assert sum(counts[1:]) == later_losses, f"later status words {counts[1:]}"
    assert reported == LOST_MAX + later_losses
    assert sorted(hits) == sorted(bench.captured)
    assert bench.lost == 8 + earlier_losses + later_losses
    assert int(dut.lost_count.value) == bench.lost, "lost_count must count every lost hit"


@cocotb.test()
async def test_lost_total_saturates(dut):
    """Lost-hit total loaded to 2**32-11, then two channels strobing every cycle: lost_count
    reaches 2**32-1 and holds there while more hits are lost (checkers bound, their own total
    loaded alike)."""
    bench = Bench(dut, seed=72)
    await bench.start()
    await first_hit(bench)
    await run_until_no_push(bench)
    add_losses(dut.u_packer, bench.model.packer, bench.num_ch, bench.tmr,
               total_add=LOST_TOTAL_MAX - 10 - bench.model.packer.lost_out)
    bench.hit_source = random_hits(1.0, [0, 1])
    await bench.run(40)
    await bench.drain()
    assert bench.lost > 10
    assert int(dut.lost_count.value) == LOST_TOTAL_MAX
    hits, reported = decode_stream(bench.readout.words)
    assert sorted(hits) == sorted(bench.captured)
    assert reported == bench.lost, "the status words still report every lost hit"


@cocotb.test()
async def test_reset_with_state_pending(dut):
    """Reset with a write request held, a full FIFO, captures waiting and lost hits not yet
    reported: all discarded, nothing of it written after reset, lost_count and fifo_hwm back to
    0, the next run written from ring address 0."""
    bench = Bench(dut, seed=73)
    await bench.start()
    for round_no in range(2):
        lost_before = bench.lost
        await fill_fifo_grants_held(bench)
        for channel in range(bench.num_ch):
            bench.hit_at(bench.spec_cycle + 1, channel)
        bench.hit_at(bench.spec_cycle + 2, 0)
        await bench.run(3)
        model = bench.model
        assert model.wr_req and model.count() == bench.fifo_depth and all(model.cap_valid)
        assert model.packer.pending == 1 and bench.lost == lost_before + 1
        await bench.reset(1 + round_no)
        assert int(dut.lost_count.value) == 0 and int(dut.fifo_hwm.value) == 0
        assert int(dut.ring_wr_ptr.value) == 0 and not int(dut.wr_req.value)
        bench.grants.stalled = False
        bench.hit_source = random_hits(0.1 / bench.num_ch)
        await bench.run(300)
        await bench.drain()
        bench.check_stream(f"after reset {round_no} with state pending")
        assert bench.written and bench.written[0][1] == 0


@cocotb.test()
async def test_rd_ptr_out_of_ring(dut):
    """A readout pointer at or above BUF_DEPTH counts as no space, with the checkers bound: no
    request is raised, the FIFO fills; back in range, writing resumes and nothing is lost from
    the FIFO."""
    bench = Bench(dut, seed=74)
    assert bench.buf_depth < 1 << bench.addr_w, "needs BUF_DEPTH below 2**ADDR_W"
    await bench.start()
    bench.hit_source = random_hits(0.5 / bench.frame_len / bench.num_ch)
    await bench.run(200)
    kept = bench.readout.ptr
    bench.readout.stalled = True
    bench.readout.ptr = (1 << bench.addr_w) - 1
    await bench.run(bench.frame_len)
    await bench.run_until(lambda: bench.model.count() == bench.fifo_depth,
                          bench.frame_len * 40 * (bench.fifo_depth + 4))
    await bench.run(bench.frame_len * 4)
    assert not bench.model.wr_req and not int(dut.wr_req.value)
    bench.readout.ptr = kept
    bench.readout.stalled = False
    await bench.drain()
    bench.check_stream("readout pointer out of the ring, then back")


@cocotb.test()
async def test_rd_ptr_backward(dut):
    """The readout pointer moved back by two words: an interface violation that eb_top_chk must
    flag (this test is expected to fail on that assertion)."""
    bench = Bench(dut, seed=75)
    await bench.start()
    bench.hit_source = random_hits(0.2 / bench.num_ch)
    await bench.run_until(lambda: bench.readout.ptr >= 4, 2000)
    bench.hit_source = None
    bench.readout.stalled = True
    bench.readout.ptr -= 2
    await bench.run(10)


@cocotb.test()
async def test_rd_ptr_past_write(dut):
    """The readout pointer moved three words past the write pointer: an interface violation
    that eb_top_chk must flag (this test is expected to fail on that assertion)."""
    bench = Bench(dut, seed=76)
    await bench.start()
    bench.hit_source = random_hits(0.2 / bench.num_ch)
    await bench.run_until(lambda: bench.readout.ptr >= 4, 2000)
    bench.hit_source = None
    await bench.drain(flush_hit=False)
    bench.readout.stalled = True
    bench.readout.ptr = (bench.model.wr_ptr + 3) % bench.buf_depth
    await bench.run(10)


def flip_bits(handle, bits):
    """Flips bits of a register in this cycle, once the clock edge that starts it has updated
    the register (before that, the simulator still shows the old value)."""
    async def flip():
        await ReadWrite()
        value = int(handle.value)
        for bit in bits:
            value ^= 1 << bit
        handle.value = value
    cocotb.start_soon(flip())


def upsets_by_cycle(plan):
    """Hit source that applies plan[spec cycle](bench) at the start of that cycle, before the
    design's and the model's update of it; the upsets land with the cycle's inputs."""
    def source(bench, spec):
        action = plan.pop(spec, None)
        if action is not None:
            action(bench)
        return {}
    return source


@cocotb.test()
async def test_capture_register_upsets(dut):
    """One upset in a capture register's height, one in its fine timestamp and one in its
    epoch bits, each while the register waits: one hit word with a wrong height, one with a
    wrong fine timestamp, and for the epoch a needless epoch word for the wrong epoch before
    that hit and one for the true epoch after it; tmr_err stays low. Runs without the checkers,
    which see the wrong capture."""
    bench = Bench(dut, seed=77)
    await bench.start()
    hits = [(10 + 40 * index, (3 * index) % bench.num_ch) for index in range(8)]
    for spec, channel in hits:
        bench.hit_at(spec, channel)
    # (hit index, capture bit, what it is): the register is full in the cycle after its strobe.
    upsets = [(2, 1, "height"), (4, HEIGHT_FIELD_W + 3, "fine"),
              (6, HEIGHT_FIELD_W + FINE_W + 2, "epoch")]
    expected_changes = {}

    def upset(channel, bit):
        def action(bench):
            assert bench.model.cap_valid[channel]
            flip_bits(bench.handle("u_capture.cap_pack_entry_c"), [channel * CAPTURE_W + bit])
            if bit < HEIGHT_FIELD_W:
                bench.model.cap_height[channel] ^= 1 << bit
                change = (0, 1 << bit)
            else:
                bench.model.cap_stamp[channel] ^= 1 << (bit - HEIGHT_FIELD_W)
                change = (1 << (bit - HEIGHT_FIELD_W), 0)
            spec, stamp, height = bench.outstanding[channel][-1]
            bench.outstanding[channel][-1] = (spec, stamp ^ change[0], height ^ change[1])
            index = bench.captured.index((stamp, channel, height))
            bench.captured[index] = (stamp ^ change[0], channel, height ^ change[1])
            expected_changes[(stamp, channel, height)] = bench.captured[index]
        return action

    plan = {hits[index][0] + 1: upset(hits[index][1], bit) for index, bit, _ in upsets}
    bench.hit_source = upsets_by_cycle(plan)
    await bench.run(hits[-1][0] + 40)
    assert not plan, "an upset was not applied"
    bench.hit_source = None
    await bench.drain(flush_hit=False)
    read_hits, reported = decode_stream(bench.readout.words)
    assert reported == 0 and len(expected_changes) == len(upsets)
    assert sorted(read_hits) == sorted(bench.captured), "hits differ beyond the upset fields"
    epochs = [word for word in bench.readout.words if word_type(word) == TYPE_EPOCH]
    true_epoch = epochs[0]
    assert epochs == [true_epoch, true_epoch ^ (1 << 2), true_epoch], \
        f"epoch words {[hex(word) for word in epochs]}"
    kinds = [word_type(word) for word in bench.readout.words]
    assert kinds.count(TYPE_HIT) == len(hits)
    dut._log.info("capture upsets: %s", {str(k): str(v) for k, v in expected_changes.items()})


@cocotb.test()
async def test_fifo_storage_upsets(dut):
    """One upset in each of three words waiting in the FIFO (grants held off): a height bit of
    one hit word, the low type bit of another (01 to 00: an empty word) and the high type bit of
    a third (01 to 11: a status word); the head word is upset while it is offered. Each is
    written with exactly that one bit wrong and every other word as without the upset; tmr_err
    stays low. Runs without the checkers, which keep their own copy of the FIFO words."""
    bench = Bench(dut, seed=78)
    await bench.start()
    await first_hit(bench)
    await fill_fifo_grants_held(bench)
    flips = {}                          # ring address: (word before, word written)

    def upset(position, bit):
        def action(bench):
            model = bench.model
            index = (len(bench.written) + position) % bench.fifo_depth
            flip_bits(bench.handle("u_fifo.u_mem.storage_q"), [index * 32 + bit])
            before = model.fifo[position]
            assert word_type(before) == TYPE_HIT
            if bit >= TYPE_LOW_BIT and position > 0:
                # No longer a hit word: the bench must not wait for it to be offered.
                channel = (before >> 26) & 0xF
                offered = 1 if model.wr_req else 0
                ahead = sum(1 for word in model.fifo[offered:position]
                            if word_type(word) == TYPE_HIT and (word >> 26) & 0xF == channel)
                del bench.outstanding[channel][ahead]
            model.fifo[position] ^= 1 << bit
            flips[(model.wr_ptr + position) % bench.buf_depth] = (before, model.fifo[position])
        return action

    # The head is upset while it is offered (wr_req held since the FIFO filled).
    start = bench.spec_cycle + 1
    middle, last = bench.fifo_depth // 2, bench.fifo_depth - 1
    plan = {start: upset(0, 0), start + 1: upset(middle, TYPE_LOW_BIT),
            start + 2: upset(last, TYPE_LOW_BIT + 1)}
    bench.hit_source = upsets_by_cycle(plan)
    await bench.run(4)
    assert not plan and bench.model.wr_req
    bench.hit_source = None
    bench.grants.stalled = False
    await bench.drain(flush_hit=False)
    words = list(bench.readout.words)
    for addr, (before, written) in flips.items():
        assert words[addr] == written and bin(before ^ written).count("1") == 1
        words[addr] = before
    hits, reported = decode_stream(words)
    assert sorted(hits) == sorted(bench.captured) and reported == 0
    assert [word_type(bench.readout.words[addr]) for addr in sorted(flips)] == \
        [TYPE_HIT, 0, TYPE_STATUS]
    dut._log.info("FIFO upsets written: %s", {addr: (hex(b), hex(w))
                                              for addr, (b, w) in flips.items()})


@cocotb.test()
async def test_level_and_flag_upsets(dut):
    """One upset in the ring_level register: ring_level wrong in that one cycle only; one in
    the tmr_err register: one spurious tmr_err pulse."""
    bench = Bench(dut, seed=79)
    await bench.start()
    bench.readout.stalled = True
    bench.hit_source = random_hits(0.2 / bench.num_ch)
    await bench.run(200)
    assert bench.model.ring_level > 0
    seen = {}

    def level_upset(bench):
        seen["level"] = bench.model.ring_level
        flip_bits(bench.handle("u_ring_writer.level_q"), [1])
        bench.model.ring_level ^= 1 << 1

    def flag_upset(bench):
        flip_bits(bench.handle("u_ring_writer.tmr_err_q"), [0])
        bench.tmr_err_expected = 1

    start = bench.spec_cycle + 1
    plan = {start: level_upset, start + 5: flag_upset}
    source = upsets_by_cycle(plan)
    bench.hit_source = source
    # The bench compares ring_level with the model in every cycle, so it is right again in the
    # cycle after the upset.
    await bench.run(1)
    assert int(dut.ring_level.value) == seen["level"] ^ 2
    await bench.run(5)
    assert int(dut.tmr_err.value) == 1
    await bench.run(1)
    assert int(dut.tmr_err.value) == 0 and not plan
    bench.hit_source = None
    bench.readout.stalled = False
    await bench.drain()
    bench.check_stream("ring_level and tmr_err upsets")
