"""hk_uart resets: from random flop values with random inputs during reset, every output at its
reset value from the first reset cycle; reset in every framer state (every byte of the frame)
and every transmitter step, in the middle of a cycle and on a clock edge, with the line high and
busy low at once and after; a long reset in a frame; the first frame after each reset complete
with frame counter 0 and counts from the release on."""

import cocotb

from hk_uart.hk_bench import Bench

SEED = 61


async def check_idle(bench, cycles):
    """cycles cycles without a start: the line high, busy low."""
    for _ in range(cycles):
        got = await bench.step()
        assert got["uart_tx"] == 1 and got["busy"] == 0, f"cycle {bench.cycle}: {got}"


@cocotb.test()
async def reset_from_random_state(dut):
    """The simulation's first test, so every flop starts random: rst_n falls with the clock
    running and random inputs on every pin (triggers, pulses, periods, divisors); the outputs
    are at their reset values in every reset cycle, and stay idle after the release until the
    first trigger, whose frame carries counter 0 and only the pulses since the release."""
    bench = Bench(dut, SEED)
    bench.random_in_reset = True
    bench.baud_div = 40
    await bench.start(reset_cycles=6)
    await check_idle(bench, 30)
    prm = bench.prm
    bench.pulse_source = iter(lambda: 1, None)
    await bench.run(7)
    bench.pulse_source = None
    frame, counter, words, _ = await bench.frame()
    assert counter == 0 and words[prm.num_hk] == 7 and words[-1] == 0


async def reset_at(bench, byte_idx, bit_idx, mid_cycle, reset_cycles):
    """A frame, then reset once its byte byte_idx is on the line at step bit_idx, some cycles
    into that bit; then the line idle."""
    bench.triggers.add(bench.cycle + 1)
    await bench.step()
    model = bench.model
    limit = bench.cycle + 10 * bench.prm.frame_cycles(bench.baud_div)
    while not (model.byte_idx == byte_idx and model.bit_idx == bit_idx):
        assert model.busy and bench.cycle < limit, (byte_idx, bit_idx)
        await bench.step()
    await bench.run(bench.rng.randrange(3))
    if mid_cycle:
        bench.reset_after_sample()
        await bench.step()
        await bench.reset(reset_cycles)
    else:
        await bench.reset(reset_cycles)
    await check_idle(bench, 10)


@cocotb.test()
async def reset_in_every_state(dut):
    """Reset in every byte of the frame, the transmitter at every step of the character in
    turn, alternately in the middle of a cycle (asynchronous) and for whole cycles; then in
    the start cycle and in the frame's last cycle. Each time a whole frame after."""
    bench = Bench(dut, SEED + 1)
    bench.baud_div = 40
    await bench.start()
    prm = bench.prm
    for byte_idx in range(prm.num_bytes):
        bit_idx = byte_idx % prm.char_bits
        await reset_at(bench, byte_idx, bit_idx, mid_cycle=byte_idx % 2 == 0,
                       reset_cycles=1 + byte_idx % 3)
    for bit_idx in range(prm.char_bits):
        await reset_at(bench, prm.last_byte, bit_idx, mid_cycle=bit_idx % 2 == 1,
                       reset_cycles=1)
    # In the start cycle: the request is lost with the frame.
    bench.triggers.add(bench.cycle + 1)
    bench.reset_after_sample()
    await bench.step()
    await bench.reset(2)
    await check_idle(bench, 20)
    # In the frame's last cycle: the frame counter does not step.
    frame, counter, _, _ = await bench.frame()
    bench.triggers.add(bench.cycle + 1)
    await bench.step()
    while bench.model.bit_left or bench.model.byte_idx != prm.last_byte or \
            bench.model.bit_idx != prm.char_bits - 1:
        await bench.step()
    bench.reset_after_sample()
    await bench.step()
    await bench.reset(1)
    frame, counter, _, _ = await bench.frame()
    assert counter == 0


@cocotb.test()
async def long_reset_in_frame(dut):
    """rst_n held low for 500 cycles from the middle of a character, triggers and pulses on the
    pins: the line high and busy low throughout and after, until the next trigger."""
    bench = Bench(dut, SEED + 2)
    bench.baud_div = 47
    await bench.start()
    bench.triggers.add(bench.cycle + 1)
    await bench.run(123)
    assert bench.model.busy
    bench.random_in_reset = True
    bench.reset_after_sample()
    await bench.step()
    for _ in range(500):
        got = await bench.step()
        assert (got["uart_tx"], got["busy"], got["tmr_err"]) == (1, 0, 0)
    bench.rst_n = 1
    await check_idle(bench, 300)
    _, counter, _, _ = await bench.frame()
    assert counter == 0
