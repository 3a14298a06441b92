"""hk_uart upsets. With TMR: a single-replica upset in every bit of every TMR register (all three
replicas), at random cycles and at bit ends, under back-to-back frames with random pulses,
changes neither uart_tx nor busy in any cycle (compared with a copy of the model that sees no
upset) and shows on tmr_err one cycle later; every frame still decodes. Two replicas of one bit
in the same cycle change the voted value as the model says. Without TMR: one upset in every bit
of every control register, with the specification's safe-state behaviour. Upsets of the
unprotected registers with the effect the specification's table gives them."""

import cocotb

from hk_uart.hk_bench import Bench
from hk_uart.hk_frame import FrameError, parse_frame
from hk_uart.hk_model import (DATA_COUNT, DATA_CRC, DATA_OVR_COUNT, DATA_OVR_SAMPLE,
                              DATA_SAMPLE, DATA_SNAPSHOT, DATA_TMR_ERR, TMR_PATHS)
from hk_uart.pulses import PulseTrain
from hk_uart.tmr import find_tmr_registers

SEED = 71
TMR_REGS = tuple(TMR_PATHS)


def every_bit(prm):
    return [(reg, bit) for reg in TMR_REGS for bit in range(prm.reg_width(reg))]


async def busy_bench(dut, seed, baud_div=33):
    """Frames nearly back to back from the period, random pulses and words."""
    bench = Bench(dut, seed)
    bench.baud_div = baud_div
    await bench.start()
    prm = bench.prm
    bench.period = prm.frame_cycles(baud_div) + 3
    bench.pulse_source = PulseTrain(prm.num_pulse, "random", probability=0.2, seed=seed)
    bench.hk = [bench.rng.getrandbits(16) for _ in range(prm.num_hk)]
    return bench


async def wait_bit_end(bench):
    """Steps until the next cycle is a bit end of a frame."""
    for _ in range(10_000):
        if bench.model.busy and bench.model.bit_left == 0:
            return
        await bench.step()
    raise AssertionError("no bit end")


@cocotb.test()
async def tmr_registers_as_specified(dut):
    """The design's TMR registers are the specification's five, at its widths and paths."""
    bench = Bench(dut, SEED)
    prm = bench.prm
    found = {reg.path: reg.width for reg in find_tmr_registers(dut, prm.num_rep)}
    expected = {TMR_PATHS[reg]: prm.reg_width(reg) for reg in TMR_REGS}
    assert found == expected, f"TMR registers {found}, specification {expected}"


@cocotb.test()
async def single_upset_every_bit(dut):
    """Every bit of every TMR register, each replica, one at a time: two thirds at random
    cycles, a third in a cycle that ends a bit."""
    bench = await busy_bench(dut, SEED + 1)
    prm = bench.prm
    assert prm.tmr_ctrl, "single-replica upsets need TMR"
    bench.start_shadow()
    bench.compare_state = True
    targets = [(reg, bit, replica) for reg, bit in every_bit(prm)
               for replica in range(prm.num_rep)]
    bench.rng.shuffle(targets)
    flagged = 0
    for number, (reg, bit, replica) in enumerate(targets):
        await bench.run(bench.rng.randrange(3, 25))
        if number % 3 == 0:
            await wait_bit_end(bench)
        bench.upset_next(reg, replica, bit)
        await bench.step()
        got = await bench.step()
        flagged += got["tmr_err"]
    bench.period = 0
    bench.pulse_source = None
    await bench.run_until_idle()
    frames = len(bench.scoreboard.frames)
    dut._log.info("%d single-replica upsets, %d flagged on tmr_err, %d frames decoded, "
                  "%d cycles compared with the upset-free model", len(targets), flagged,
                  frames, bench.compared)
    # Frames follow each other every frame_cycles + 3 cycles; the last one may be cut short.
    assert flagged == len(targets)
    assert frames >= bench.compared // (prm.frame_cycles(bench.baud_div) + 3) - 1 >= 1


@cocotb.test()
async def two_replicas_same_cycle(dut):
    """Two replicas of one bit flipped in one cycle: the voted value changes and voter refresh
    keeps it, as the model says; frames may come out wrong and the line is compared with the
    model, not decoded. Each run ends in a reset so that a huge divisor cannot stall it."""
    bench = await busy_bench(dut, SEED + 2)
    prm = bench.prm
    bench.scoreboard.enabled = False
    bench.compare_state = True
    targets = every_bit(prm)
    bench.rng.shuffle(targets)
    for reg, bit in targets[:120]:
        await bench.run(bench.rng.randrange(1, 30))
        first = bench.rng.randrange(prm.num_rep)
        bench.upset_next(reg, first, bit)
        bench.upset_next(reg, (first + 1) % prm.num_rep, bit)
        await bench.run(bench.rng.randrange(5, 200))
        if bench.rng.random() < 0.3:
            await bench.reset(1)
    await bench.reset(1)


@cocotb.test()
async def tmr0_upset_every_bit(dut):
    """Without TMR, one upset in every bit of every control register, the model predicting the
    outcome (illegal framer modes and byte indexes leave for IDLE, an illegal bit step ends the
    character); a reset after each, so that a wrong divisor cannot stall the run."""
    bench = await busy_bench(dut, SEED + 3)
    prm = bench.prm
    assert not prm.tmr_ctrl
    bench.scoreboard.enabled = False
    # Illegal framer states and byte indexes in IDLE look like IDLE on the pins; the state
    # itself shows whether they are left at the next edge, as the specification says.
    bench.compare_state = True
    for reg, bit in every_bit(prm):
        await bench.run(bench.rng.randrange(1, 40))
        bench.upset_next(reg, 0, bit)
        await bench.run(bench.rng.randrange(20, 150))
        await bench.reset(1)
        await bench.run(bench.rng.randrange(1, 4))


async def frame_with_upset(bench, name, index, bit, when):
    """One frame with a data upset at cycle `when` after its start cycle; returns the decoded
    (counter, words) or the FrameError."""
    bench.triggers.add(bench.cycle + 1)
    await bench.step()
    bench.data_upset_at(bench.cycle + when, name, index, bit)
    await bench.run_until_idle(fast=False)
    _, receiver = bench.scoreboard.received[-1]
    try:
        counter, _, words = parse_frame(receiver.values(), bench.prm.num_words)
    except FrameError as error:
        return error
    return counter, words


@cocotb.test()
async def unprotected_upsets(dut):
    """The specification's table of unprotected registers, each upset with its stated effect:
    a snapshot word or a sample flipped before its byte is loaded goes out flipped under a good
    CRC, after it none; a pulse or overrun counter flipped is off by 2**b in the next frame; the
    CRC flipped in a frame spoils that frame's CRC, between frames nothing; the tmr_err flop
    flipped shows for one cycle."""
    bench = Bench(dut, SEED + 4)
    bench.baud_div = 32
    await bench.start()
    prm = bench.prm
    bench.scoreboard.enabled = False
    bench.hk = [bench.rng.getrandbits(16) for _ in range(prm.num_hk)]
    # The last housekeeping word's high byte is byte 5 + 2 * (NUM_HK - 1), loaded when the
    # byte before it ends; a byte is CHAR_BITS bits of two cycles.
    word = prm.num_hk - 1
    early, late = 2, 2 * prm.char_bits * (5 + 2 * word) + 5
    counter, words = await frame_with_upset(bench, DATA_SNAPSHOT, word, 15, early)
    assert words[word] == bench.hk[word] ^ 0x8000
    counter, words = await frame_with_upset(bench, DATA_SNAPSHOT, word, 15, late)
    assert words[word] == bench.hk[word]
    counter, words = await frame_with_upset(bench, DATA_SAMPLE, 0, 0, early)
    assert words[prm.num_hk] == 1
    counter, words = await frame_with_upset(bench, DATA_OVR_SAMPLE, 0, 3, early)
    assert words[-1] == 8
    # Counters: flipped during a frame, seen in the next one.
    await frame_with_upset(bench, DATA_COUNT, prm.num_pulse - 1, prm.cnt_w - 1, 5)
    counter, words = await frame_with_upset(bench, DATA_OVR_COUNT, 0, 2, 5)
    assert words[prm.num_hk + prm.num_pulse - 1] == 1 << (prm.cnt_w - 1)
    counter, words = await frame_with_upset(bench, DATA_SNAPSHOT, 0, 0, late)
    assert words[-1] == 4 and words[0] == bench.hk[0]
    # The CRC flipped in the frame: the frame's CRC is wrong; flipped between frames: nothing.
    error = await frame_with_upset(bench, DATA_CRC, 0, 7, 30)
    assert isinstance(error, FrameError) and "CRC" in str(error), error
    bench.data_upset_at(bench.cycle + 3, DATA_CRC, 0, 9)
    await bench.run(5)
    counter, words = await frame_with_upset(bench, DATA_SNAPSHOT, 0, 0, late)
    assert words[0] == bench.hk[0]
    # The tmr_err flop: high for one cycle (the model predicts it cycle by cycle).
    bench.data_upset_at(bench.cycle + 2, DATA_TMR_ERR, 0, 0)
    await bench.run(4)


@cocotb.test()
async def random_state_recovers(dut):
    """Every register written with random values (each replica on its own, so the voted state is
    random too), the divisor and bit counter kept small so that a frame in flight ends soon:
    the model follows the design from that state in every cycle until the block is idle, with
    no reset; then a frame from the state reached decodes correctly. Twenty rounds."""
    bench = Bench(dut, SEED + 5)
    bench.baud_div = 40
    bench.compare_state = True
    await bench.start()
    prm = bench.prm
    rng = bench.rng
    board = bench.scoreboard
    small_baud = (1 << 12) - 1                   # frac_acc, bit_left[7:0]
    small_div = ((1 << 7) - 1) << (4 + 16)        # div[6:0]
    for _ in range(20):
        board.enabled = False
        for reg in TMR_REGS:
            width = prm.reg_width(reg)
            for replica in range(prm.num_rep):
                value = rng.getrandbits(width)
                if reg == "baud":
                    value &= small_baud | small_div
                    value |= 2 << (4 + 16 + 4)  # a divisor of at least two cycles a bit
                for bit in range(width):
                    if (value ^ int(bench.model.packed(reg))) >> bit & 1:
                        bench.upset_next(reg, replica, bit)
        for name, count, width in ((DATA_SNAPSHOT, prm.num_hk, 16), (DATA_COUNT, prm.num_pulse,
                                   prm.cnt_w), (DATA_SAMPLE, prm.num_pulse, prm.cnt_w),
                                   (DATA_OVR_COUNT, 1, 16), (DATA_OVR_SAMPLE, 1, 16),
                                   (DATA_CRC, 1, 16)):
            for index in range(count):
                for bit in range(width):
                    if rng.getrandbits(1):
                        bench.data_upset_at(bench.cycle + 1, name, index, bit)
        await bench.step()
        for _ in range(20_000):
            if not bench.model.busy and not bench.model.illegal_state:
                break
            await bench.step()
        assert not bench.model.busy, "no recovery to idle"
        await bench.run(3)
        # The scoreboard takes the state reached as its start: frames since reset, counts.
        board.reset()
        board.completed = bench.model.fcnt
        board.pulses = list(bench.model.count)
        board.overruns = bench.model.ovr_count
        board.period_count = bench.model.period_cnt
        board.enabled = True
        bench.hk = [rng.getrandbits(16) for _ in range(prm.num_hk)]
        await bench.frame()
