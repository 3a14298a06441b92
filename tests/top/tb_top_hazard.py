"""Scrub and write-back hazard corner cases of nibble_scrub at the top level: client writes
between the read that found an error and its write-back, a double error in a word about to be
overwritten, two corrections in one frame, queue overflow, directed and in a random run that
keeps the queue full, and reset with a write-back pending plus upsets in one frame-counter
replica."""

import random

import cocotb

from model import hsiao
from model.top_model import PHASE_WRITEBACK, READ_LAT, WB_QUEUE_DEPTH
from top.tb_top_bench import Bench

FRAME_TMR = "u_sched.u_frame_tmr.replica_q"
QUEUE_TMR = "u_scrub_ctrl.u_queue_tmr.replica_q"


def wb_pins(frame, frame_len, ahead=0):
    """Spec cycle in which the write-back of a correction found in frame is on the pins, with
    ahead older live entries in the queue."""
    return (frame + 1 + ahead) * frame_len + PHASE_WRITEBACK + 1


async def run_to(bench, spec):
    """Run until the current cycle is spec."""
    assert bench.spec_cycle < spec, f"cycle {spec} already passed"
    await bench.run(spec - bench.spec_cycle)


def writes_to(bench, addr, since):
    """Spec cycles of every memory write to addr from bench cycle since on."""
    return [cyc - bench.cycle0_bench for cyc, _, _ in bench.mem_writes(addr, since)]


def report(bench, name, spec):
    """Outputs of spec cycle spec, which must have name high."""
    cycle = bench.spec_to_bench(spec)
    for cyc, got in bench.pulses(name):
        if cyc == cycle:
            return got
    raise AssertionError(f"no {name} in spec cycle {spec}")


def design_queue(bench):
    """(valid, address) of every entry of every replica of the design's queue register, each
    entry read as {valid, address} (the field order of the package's queue entry struct)."""
    handle = bench.handle(QUEUE_TMR)
    entry_w = 1 + bench.addr_w
    width = WB_QUEUE_DEPTH * entry_w
    replicas = 3 if bench.tmr else 1
    assert len(handle) == replicas * width, f"queue register is {len(handle)} bits"
    value = int(handle.value)
    entries = []
    for replica in range(replicas):
        word = value >> (replica * width)
        fields = [(word >> (entry * entry_w)) & ((1 << entry_w) - 1)
                  for entry in range(WB_QUEUE_DEPTH)]
        entries.append([(field >> bench.addr_w, field & ((1 << bench.addr_w) - 1))
                        for field in fields])
    return entries


def corrupt(bench, addr, bits):
    good = bench.sram.words[addr]
    bench.sram.flip_now(addr, bits)
    return good


@cocotb.test()
async def test_write_cancels_writeback(dut):
    """A client write between the read that found a single-bit error and its write-back cancels
    the write-back, whether the error was found by the scrub or by a client read, with the entry
    still in the pipeline or already waiting in the queue; a write after the write-back does not."""
    bench = Bench(dut, seed=101)
    await bench.start()
    frame_len = bench.frame_len
    far = bench.depth - 200
    for case in ("scrub", "scrub_queued", "read", "read_queued", "scrub_after", "read_after"):
        frame = bench.spec_cycle // frame_len + 8
        since = bench.bench_cycle
        new_data = bench.rng.getrandbits(bench.data_w)
        queued = case.endswith("queued")
        after = case.endswith("after")
        if case.startswith("scrub"):
            target = frame % bench.depth
            corrupt(bench, target, [bench.rng.randrange(bench.code_w)])
            if queued:
                # A client correction in the same frame goes into the queue first.
                ahead = far + frame % 50
                corrupt(bench, ahead, [3])
                bench.rd.push(addr=ahead, at=frame * frame_len + 1)
        else:
            target = far + 60 + frame % 50
            if queued:
                # Two corrections of the frame before wait ahead of this one.
                prev = frame - 1
                corrupt(bench, prev % bench.depth, [7])
                older = far + 120 + frame % 50
                corrupt(bench, older, [bench.code_w - 1])
                bench.rd.push(addr=older, at=prev * frame_len + 1)
            corrupt(bench, target, [bench.rng.randrange(bench.code_w)])
            bench.rd.push(addr=target, at=frame * frame_len + 1)
        slip = 1 if queued or after else 0
        write_slot = (frame + 1 + slip) * frame_len
        bench.wr.push(addr=target, data=new_data, at=write_slot)
        await run_to(bench, (frame + 4) * frame_len)
        writes = writes_to(bench, target, since)
        if after:
            assert writes == [wb_pins(frame, frame_len), write_slot + 1], f"{case}: writes {writes}"
        else:
            assert writes == [write_slot + 1], f"{case}: writes {writes}, write-back not cancelled"
        assert bench.sram.words[target] == hsiao.encode(new_data, bench.data_w), case
        source = 1 if case.startswith("scrub") else 0
        found = frame * frame_len + (2 if source else 1) + READ_LAT
        got = report(bench, "corr_pulse", found)
        assert got["corr_addr"] == target and got["err_from_scrub"] == source, case
        if queued and case.startswith("scrub"):
            assert writes_to(bench, ahead, since) == [wb_pins(frame, frame_len)], case
    await bench.drain()
    bench.finish("write cancels write-back")


@cocotb.test()
async def test_double_error_then_overwrite(dut):
    """A double error in a word a client is about to overwrite: flagged by the scrub and by a
    client read, never written back; the client's data lands and reads back clean."""
    bench = Bench(dut, seed=111)
    await bench.start()
    frame_len = bench.frame_len
    frame = bench.spec_cycle // frame_len + 10
    target = frame % bench.depth
    corrupt(bench, target, [1, bench.data_w + 2])
    since = bench.bench_cycle
    new_data = bench.rng.getrandbits(bench.data_w)
    bench.rd.push(addr=target, at=frame * frame_len + 1)
    bench.wr.push(addr=target, data=new_data, at=(frame + 1) * frame_len)
    await run_to(bench, (frame + 3) * frame_len)
    bench.rd.push(addr=target)
    await bench.drain()
    assert writes_to(bench, target, since) == [(frame + 1) * frame_len + 1]
    client = report(bench, "uncorr_pulse", frame * frame_len + 1 + READ_LAT)
    scrub = report(bench, "uncorr_pulse", frame * frame_len + 2 + READ_LAT)
    assert (client["uncorr_addr"], client["err_from_scrub"]) == (target, 0)
    assert (scrub["uncorr_addr"], scrub["err_from_scrub"]) == (target, 1)
    last = bench.responses()[-1]
    assert last[1:] == (new_data, 0, 0, 0)
    bench.finish("double error then overwrite")


@cocotb.test()
async def test_two_errors_one_frame(dut):
    """A client read and a scrub read both find errors in one frame: reports in consecutive
    cycles with the right source, write-backs in consecutive write-back slots, client first."""
    bench = Bench(dut, seed=121)
    await bench.start()
    frame_len = bench.frame_len
    for client_bits in ([5], [2, 11]):
        frame = bench.spec_cycle // frame_len + 6
        scrubbed = frame % bench.depth
        client_addr = bench.depth - 300 - frame % 100
        since = bench.bench_cycle
        good_scrub = corrupt(bench, scrubbed, [bench.data_w + 1])
        corrupt(bench, client_addr, client_bits)
        bench.rd.push(addr=client_addr, at=frame * frame_len + 1)
        await run_to(bench, (frame + 4) * frame_len)
        name = "corr_pulse" if len(client_bits) == 1 else "uncorr_pulse"
        client = report(bench, name, frame * frame_len + 1 + READ_LAT)
        assert client[name.replace("pulse", "addr")] == client_addr and not client["err_from_scrub"]
        scrub = report(bench, "corr_pulse", frame * frame_len + 2 + READ_LAT)
        assert scrub["corr_addr"] == scrubbed and scrub["err_from_scrub"]
        if len(client_bits) == 1:
            assert writes_to(bench, client_addr, since) == [wb_pins(frame, frame_len)]
            assert writes_to(bench, scrubbed, since) == [wb_pins(frame, frame_len, ahead=1)]
        else:
            assert writes_to(bench, client_addr, since) == []
            assert writes_to(bench, scrubbed, since) == [wb_pins(frame, frame_len)]
        assert bench.sram.words[scrubbed] == good_scrub
    await bench.drain()
    bench.finish("two errors in one frame")


@cocotb.test()
async def test_queue_overflow(dut):
    """Sustained single-bit upsets found by both readers every frame overflow the write-back
    queue: wb_drop pulses, dropped words keep their error, the others are corrected."""
    bench = Bench(dut, seed=131)
    await bench.start()
    frame_len = bench.frame_len
    first = bench.spec_cycle // frame_len + 4
    frames = 8
    since = bench.bench_cycle
    good = {}
    for frame in range(first, first + frames):
        scrubbed = frame % bench.depth
        client_addr = bench.depth - 500 + frame % 200
        good[scrubbed] = corrupt(bench, scrubbed, [frame % bench.code_w])
        good[client_addr] = corrupt(bench, client_addr, [(frame * 3) % bench.code_w])
        bench.rd.push(addr=client_addr, at=frame * frame_len + 1)
    await run_to(bench, (first + frames + 2 * frames) * frame_len)
    await bench.drain()
    drops = bench.pulses("wb_drop", since)
    assert drops, "no wb_drop although two corrections arrived every frame"
    dropped = {event[2] for event in bench.events("drop")}
    assert len(drops) == len(bench.events("drop"))
    for addr, word in good.items():
        if addr in dropped:
            assert bench.sram.words[addr] != word, f"dropped word {addr:#x} was written back"
        else:
            assert bench.sram.words[addr] == word, f"word {addr:#x} not corrected"
    dut._log.info("queue overflow: %d drops of %d corrections", len(drops), 2 * frames)
    bench.finish("queue overflow")


@cocotb.test()
async def test_queue_fill_random(dut):
    """Random client traffic on a small pool of words, the read port asking in every read slot,
    and random memory upsets where the readers look: each client read request and each frame's
    word two ahead of the sweep pointer take one upset (one bit in nine of ten, two in the
    tenth) with probability 0.8, at random bits, and the rest of the pool one upset in ten
    cycles. A client read and a scrub read then often both find a correction in one frame, more
    than its one write-back slot drains: the write-back queue fills, client writes kill
    entries, and wb_drop is the model's in every cycle (the bench compares every output); with
    TMR, replica upsets of the queue as well."""
    bench = Bench(dut, seed=151)
    await bench.start()
    depth, code_w, frame_len = bench.depth, bench.code_w, bench.frame_len
    rng = random.Random(1511)
    pool = list(range(depth // 2, depth // 2 + 8))
    pick = lambda rng: rng.choice(pool)  # noqa: E731
    bench.wr.random_traffic(pick, gap_max=8)
    bench.rd.random_traffic(pick, gap_max=0)

    def upset_bits():
        return rng.sample(range(code_w), 2 if rng.random() < 0.1 else 1)

    cycles = 4000
    start = bench.bench_cycle + 1
    if bench.tmr:
        for offset in range(11, cycles, 37):
            bench.upset_at(start + offset, QUEUE_TMR, rng.randrange(3),
                           rng.randrange(len(bench.handle(QUEUE_TMR)) // 3))
    # The sweep paused twice: the queue still drains, and fills from client reads alone.
    for low in (1200, 2900):
        bench.at(start + low, lambda hooked: setattr(hooked, "scrub_en", 0))
        bench.at(start + low + 160, lambda hooked: setattr(hooked, "scrub_en", 1))
    full_cycles = 0
    upsets = 0
    seen_request = None
    for _ in range(cycles):
        # Upsets land at the start of the coming cycle, before its memory access; a request is
        # read from memory in the cycle after its grant, a scrub word two frames on.
        request = bench.rd.current
        if request is not None and request is not seen_request:
            seen_request = request
            if rng.random() < 0.8:
                bench.sram.flip_now(request["addr"], upset_bits())
                upsets += 1
        coming = bench.spec_cycle + 1
        if coming % frame_len == 0 and bench.scrub_en and rng.random() < 0.8:
            bench.sram.flip_now((bench.model.ptr + 2) % depth, upset_bits())
            upsets += 1
        if rng.random() < 0.1:
            bench.sram.flip_now(rng.choice(pool), upset_bits())
            upsets += 1
        await bench.one_cycle()
        if len(bench.model.queue.entries) == WB_QUEUE_DEPTH:
            full_cycles += 1
    await bench.drain()
    drops = bench.pulses("wb_drop")
    predicted = bench.events("drop")
    by_source = {"client": 0, "scrub": 0}
    for event in bench.events("corr"):
        by_source["scrub" if event[3] else "client"] += 1
    dut._log.info("queue fill: %d cycles, %d memory upsets, %d corrections (%d client, %d "
                  "scrub), %d enqueued, %d write-backs, queue full at %d cycle ends, %d wb_drop "
                  "(model %d)", cycles, upsets, sum(by_source.values()), by_source["client"],
                  by_source["scrub"], len(bench.events("enqueue")),
                  len(bench.events("writeback_issue")), full_cycles, len(drops), len(predicted))
    assert len(drops) == len(predicted), f"{len(drops)} wb_drop pulses, model {len(predicted)}"
    # The run must have done what it is for: the queue full for long stretches and overflowing.
    assert len(drops) >= 80, f"only {len(drops)} wb_drop pulses: the queue rarely overflowed"
    assert full_cycles >= 400, f"the queue was full at only {full_cycles} cycle ends"
    assert by_source["client"] > 250 and by_source["scrub"] > 250, by_source
    bench.finish("queue fill random")


@cocotb.test()
async def test_reset_pending_writeback_with_upset(dut):
    """Reset in mid-frame with a write-back pending in the design's queue, plus upsets in one
    replica of the frame counter before it, in the cycle in which reset releases, in cycle 0 and
    later, under traffic: the model's schedule and latencies hold, tmr_err pulses once per upset,
    the queue is empty after the reset, nothing writes the word until the next sweep's
    write-back, and that write-back corrects it."""
    bench = Bench(dut, seed=141)
    if not bench.tmr:
        raise AssertionError("this test needs TMR_CTRL = 1")
    await bench.start()
    frame_len = bench.frame_len
    target = 30
    frame = target
    good = corrupt(bench, target, [bench.data_w - 1])
    # A client correction in the same frame goes first, so the scrub's write-back waits.
    ahead = bench.depth - 7
    corrupt(bench, ahead, [4])
    bench.rd.push(addr=ahead, at=frame * frame_len + 1)
    await run_to(bench, frame * frame_len + 2)
    traffic = lambda rng: rng.randrange(bench.depth // 2, bench.depth - 8)  # noqa: E731
    bench.wr.random_traffic(traffic, gap_max=3)
    bench.rd.random_traffic(traffic, gap_max=3)
    await run_to(bench, frame * frame_len + 6)
    bench.upset_at(bench.bench_cycle + 1, FRAME_TMR, 1, 2)
    await bench.run(1)
    assert bench.queue_has(target), "the scrub correction is not pending in the model"
    await bench.run(1)
    # Precondition: the design holds the write-back too, in every replica, when reset comes.
    queue = design_queue(bench)
    assert all((1, target) in replica for replica in queue), f"design queue {queue}"
    reset_start = bench.bench_cycle + 1
    await bench.reset(2)
    # The release cycle (rst_n high, phase FRAME_LEN-1 still held) and cycle 0.
    bench.upset_at(bench.bench_cycle + 1, FRAME_TMR, 0, frame_len - 1)
    bench.upset_at(bench.bench_cycle + 2, FRAME_TMR, 1, 1)
    await bench.run(2)
    assert bench.spec_cycle == 0
    queue = design_queue(bench)
    assert not [valid for replica in queue for valid, _ in replica if valid], \
        f"design queue after reset {queue}"
    bench.upset_at(bench.bench_cycle + 1, FRAME_TMR, 2, 0)
    bench.upset_at(bench.bench_cycle + 6, FRAME_TMR, 0, 3)
    assert writes_to(bench, target, reset_start) == []
    await run_to(bench, (target + 3) * frame_len)
    assert writes_to(bench, target, reset_start) == [wb_pins(target, frame_len)]
    assert bench.sram.words[target] == good
    await bench.drain()
    tmr_pulses = bench.pulses("tmr_err", reset_start - 8)
    assert len(tmr_pulses) == 5, f"tmr_err pulses {[cyc for cyc, _ in tmr_pulses]}"
    bench.finish("reset with pending write-back and frame-counter upset")


TMR_REGISTERS = (
    "u_sched.u_frame_tmr", "u_sched.u_sweep_tmr", "u_mem_port.u_cmd_tmr",
    "u_mem_port.u_addr_tmr", "u_mem_port.u_token_tmr", "u_ecc_pipe.u_token_d_tmr",
    "u_ecc_pipe.u_token_c_tmr", "u_ecc_pipe.u_token_s_tmr", "u_wr_port.u_snoop_tmr",
    "u_scrub_ctrl.u_queue_tmr",
)


@cocotb.test()
async def test_tmr_upsets_under_traffic(dut):
    """One-bit upsets in one replica of every triplicated register, at random cycles, during
    random traffic with memory upsets: every port follows the model, tmr_err pulses once each."""
    bench = Bench(dut, seed=151)
    if not bench.tmr:
        raise AssertionError("this test needs TMR_CTRL = 1")
    await bench.start()
    pool = list(range(0, 40))
    pick = lambda rng: rng.choice(pool)  # noqa: E731
    bench.wr.random_traffic(pick, gap_max=3)
    bench.rd.random_traffic(pick, gap_max=2)
    rng = bench.rng
    cycles = 3000
    start = bench.bench_cycle
    upsets = 0
    for offset in range(10, cycles, 9):
        path = rng.choice(TMR_REGISTERS) + ".replica_q"
        width = len(bench.handle(path)) // 3
        bench.upset_at(start + offset + rng.randrange(3), path, rng.randrange(3),
                       rng.randrange(width))
        upsets += 1
    for offset in range(4, cycles, 11):
        bench.sram.flip_at(start + offset, rng.choice(pool), [rng.randrange(bench.code_w)])
    await bench.run(cycles + 10)
    await bench.drain()
    pulses = bench.pulses("tmr_err", start)
    assert len(pulses) == upsets, f"{len(pulses)} tmr_err pulses for {upsets} upsets"
    bench.finish("TMR upsets under traffic")
