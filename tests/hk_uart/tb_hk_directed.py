"""hk_uart directed tests: a full frame at the defaults, back-to-back frames and overruns at the
frame end, the trigger and the period at once, pulses in the start cycle and on every cycle,
counter and overrun saturation, the divisor changed mid-frame, divisors below the minimum,
the period changed under way. The bench compares every output with the model in every cycle
and decodes every frame with the receiver model; the tests check the specification's values
directly as well."""

import cocotb

from hk_uart.hk_bench import Bench
from hk_uart.hk_frame import crc16

SEED = 21


async def new_bench(dut, seed=SEED, baud_div=32):
    bench = Bench(dut, seed)
    bench.baud_div = baud_div
    await bench.start()
    return bench


@cocotb.test()
async def full_frame(dut):
    """Through reset: one frame, decoded by the receiver: sync, counter 0, the length byte, the
    words driven, no pulses or overruns, the CRC of bytes 2 to LAST_BYTE - 2."""
    bench = await new_bench(dut)
    prm = bench.prm
    bench.hk = [bench.rng.getrandbits(16) for _ in range(prm.num_hk)]
    frame, counter, words, receiver = await bench.frame()
    data = receiver.values()
    assert data[:5] == [0xEB, 0x90, 0, 0, prm.frame_len]
    assert len(data) == prm.num_bytes
    assert (data[-2] << 8) | data[-1] == crc16(data[2:-2])
    assert counter == 0 and words == bench.hk + [0] * (prm.num_pulse + 1)
    dut._log.info("full frame: %d bytes, %d cycles compared, %d skipped", len(data),
                  bench.compared, bench.skipped)


def frame_cycles(bench, div):
    return bench.prm.frame_cycles(div)


async def run_frames(bench, count, limit=5_000_000):
    """Until count more frames have been decoded by the scoreboard."""
    target = len(bench.scoreboard.frames) + count
    end = bench.cycle + limit
    while len(bench.scoreboard.frames) < target:
        assert bench.cycle < end, "frames did not come"
        if not await bench.skip_quiet(end - bench.cycle):
            await bench.step()
    return bench.scoreboard.frames[-count:]


@cocotb.test()
async def back_to_back_at_frame_end(dut):
    """A request in E-1 is an overrun, one in E is accepted and its start bit is in E+1; the
    second frame carries the overrun and the next frame counter."""
    bench = await new_bench(dut, baud_div=40)
    start = bench.cycle + 1
    end = start + 1 + frame_cycles(bench, 40)
    bench.triggers |= {start, end - 1, end}
    frames = await run_frames(bench, 2)
    (first, counter_a, words_a, _), (second, counter_b, words_b, _) = frames
    assert first.start == start and second.start == end, (first.start, second.start, end)
    assert (counter_a, counter_b) == (0, 1)
    assert words_a[-1] == 0 and words_b[-1] == 1


@cocotb.test()
async def trigger_and_period_at_once(dut):
    """A trigger in the cycle the period counter ticks is one request: one frame, no overrun;
    the period goes on ticking with the counter cleared, and ticks in a frame are overruns."""
    bench = await new_bench(dut, baud_div=32)
    prm = bench.prm
    period = frame_cycles(bench, 32) + 50
    bench.period = period
    await bench.step()
    # The period counter is 0 in the first cycle with period set, and ticks at P - 1.
    tick = bench.cycle + period - 1
    bench.triggers.add(tick)
    frames = await run_frames(bench, 3)
    assert frames[0][0].start == tick
    assert [frame.start for frame, *_ in frames] == [tick + n * period for n in range(3)]
    assert [words[-1] for _, _, words, _ in frames] == [0, 0, 0]
    # A period shorter than the frame: every tick in a frame is an overrun.
    bench.period = 100
    frames = await run_frames(bench, 3)
    overruns = [words[-1] for _, _, words, _ in frames]
    assert min(overruns[1:]) >= frame_cycles(bench, 32) // 100 - 1 > 0, overruns


@cocotb.test()
async def overruns_counted(dut):
    """Triggers while busy add one each to the overrun count, which the next frame carries; a
    trigger held high over a frame longer than 65,535 cycles saturates it at 0xFFFF; pulses on
    every input in every cycle of that interval saturate the counters."""
    bench = await new_bench(dut, baud_div=32)
    prm = bench.prm
    start = bench.cycle + 1
    length = frame_cycles(bench, 32)
    during = set(range(start + 3, start + length, 7))
    bench.triggers |= {start} | during
    await run_frames(bench, 1)
    bench.triggers.add(bench.cycle + 5)
    frames = await run_frames(bench, 1)
    assert frames[0][2][-1] == len(during)
    # Saturation: bits long enough for a frame of more than 65,535 cycles.
    slow = 16 * ((0xFFFF + 20) // prm.frame_bits + 1)
    assert frame_cycles(bench, slow) > 0xFFFF + 10
    bench.baud_div = slow
    bench.trigger_source = lambda cycle: 1
    bench.pulse_source = iter(lambda: (1 << prm.num_pulse) - 1, None)
    await bench.step()
    while bench.model.busy:
        await bench.step()
    # The held trigger starts the next frame at once; let it go.
    await bench.step()
    bench.trigger_source = None
    bench.pulse_source = None
    frames = await run_frames(bench, 1)
    count_max = (1 << prm.cnt_w) - 1
    assert frames[0][2][prm.num_hk:] == [count_max] * prm.num_pulse + [0xFFFF]


@cocotb.test()
async def pulses_in_start_cycles(dut):
    """Pulses only in start cycles: each is counted once, in the next frame."""
    bench = await new_bench(dut, baud_div=32)
    prm = bench.prm
    length = frame_cycles(bench, 32)
    starts = [bench.cycle + 1 + n * (length + 5) for n in range(3)]
    bench.triggers |= set(starts)
    every = (1 << prm.num_pulse) - 1
    state = {"cycle": bench.cycle}

    def source():
        state["cycle"] += 1
        return every if state["cycle"] in starts else 0
    bench.pulse_source = iter(source, None)
    frames = await run_frames(bench, 3)
    assert [frame.start for frame, *_ in frames] == starts
    counts = [words[prm.num_hk:prm.num_hk + prm.num_pulse] for _, _, words, _ in frames]
    assert counts == [[0] * prm.num_pulse] + [[1] * prm.num_pulse] * 2


@cocotb.test()
async def pulses_every_cycle(dut):
    """Pulses on every input in every cycle: each frame carries the cycles from the previous
    start cycle (included) to its own (excluded), saturated at the counter's maximum."""
    bench = await new_bench(dut, baud_div=32)
    prm = bench.prm
    bench.pulse_source = iter(lambda: (1 << prm.num_pulse) - 1, None)
    await bench.run(40)
    starts = [bench.cycle + 1]
    bench.triggers.add(starts[0])
    for gap in (3, 0, 17):
        await run_frames(bench, 1)
        starts.append(bench.cycle + 1 + gap)
        bench.triggers.add(starts[-1])
    frames = await run_frames(bench, 1)
    decoded = bench.scoreboard.frames[-4:]
    count_max = (1 << prm.cnt_w) - 1
    first_count = [words[prm.num_hk] for _, _, words, _ in decoded]
    expected = [min(40, count_max)] + [min(b - a, count_max)
                                            for a, b in zip(starts, starts[1:])]
    assert first_count == expected, (first_count, expected)
    assert frames


@cocotb.test()
async def divisor_changed_mid_frame(dut):
    """baud_div changed in every cycle of a frame: the frame keeps the divisor latched at its
    start; the next frame takes the one of its start cycle."""
    bench = await new_bench(dut, baud_div=40)
    bench.triggers.add(bench.cycle + 1)
    await bench.step()
    while bench.model.busy:
        bench.baud_div = bench.rng.randrange(0, 1 << 20)
        await bench.step()
    bench.baud_div = 53
    bench.triggers.add(bench.cycle + 1)
    await bench.step()
    while bench.model.busy:
        bench.baud_div = bench.rng.choice([32, 48, 1000, 0xFFFFF])
        await bench.step()
    await bench.step()
    first, second = bench.scoreboard.frames[-2:]
    assert (first[0].div, second[0].div) == (40, 53)
    assert second[0].end - second[0].start - 1 == frame_cycles(bench, 53)


@cocotb.test()
async def divisor_below_minimum(dut):
    """Divisors 0, 1 and 31 run at two cycles a bit."""
    bench = await new_bench(dut, baud_div=0)
    for div in (0, 1, 31):
        bench.baud_div = div
        frame, *_ = await bench.frame()
        assert frame.end - frame.start - 1 == frame_cycles(bench, 32)


@cocotb.test()
async def period_changes(dut):
    """A period at or below the count ticks at once; period 0 stops the ticks and clears the
    counter; period 1 ticks in every cycle, so frames follow each other back to back."""
    bench = await new_bench(dut, baud_div=32)
    bench.period = min(4000, bench.prm.period_mask)
    await bench.run(300)
    assert not bench.model.busy
    bench.period = 200
    await bench.step()
    assert bench.model.busy, "a period below the count did not tick at once"
    await bench.run_until_idle()
    bench.period = 0
    await bench.run(50)
    bench.period = 1
    frames = await run_frames(bench, 3)
    assert [b[0].start - a[0].end for a, b in zip(frames, frames[1:])] == [0, 0]
    bench.period = 0
    await bench.run_until_idle()


@cocotb.test()
async def frame_counter_wraps(dut):
    """The frame counter set to 0xFFFE in every replica: frames 0xFFFE, 0xFFFF, then 0."""
    bench = await new_bench(dut, baud_div=32)
    await bench.frame()
    await bench.set_frame_counter(0xFFFE)
    counters = []
    for _ in range(3):
        _, counter, _, _ = await bench.frame()
        counters.append(counter)
    assert counters == [0xFFFE, 0xFFFF, 0]


@cocotb.test()
async def frames_at_every_parity_build(dut):
    """Three frames of random words with random pulses, at this build's parity and stop bits;
    the receiver checks the parity and stop bits of every character."""
    bench = await new_bench(dut, baud_div=47)
    prm = bench.prm
    bench.pulse_source = iter(lambda: bench.rng.getrandbits(prm.num_pulse), None)
    for _ in range(3):
        bench.hk = [bench.rng.getrandbits(16) for _ in range(prm.num_hk)]
        await bench.frame()
    assert len(bench.scoreboard.frames) == 3


@cocotb.test()
async def slowest_divisor(dut):
    """The largest divisor, 0xFFFFF (65,535.9375 cycles a bit, 763 baud): byte 0 = 0xEB sends
    start 0, then 1, 1, 0: the start bit lasts 65,535 cycles, bits 1 and 2 65,536 each (the
    fraction carries), as T0 + floor(n D / 16) gives; then a reset ends the frame. The model is
    compared in every cycle, the quiet middle of each bit skipped."""
    bench = await new_bench(dut, baud_div=0xFFFFF)
    bench.triggers.add(bench.cycle + 1)
    await bench.step()
    start = bench.cycle
    await bench.step()
    frame = bench.scoreboard.current
    while len(frame.line) < 3:
        if not await bench.skip_quiet(1 << 20):
            await bench.step()
    edges = [cycle for cycle, _ in frame.line]
    assert edges == [start + 1, start + 1 + 65_535, start + 1 + 196_607], edges
    await bench.reset(2)
    await bench.run(5)
