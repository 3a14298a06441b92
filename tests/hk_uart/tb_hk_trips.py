"""hk_uart checker trips: upsets of unprotected state (any register without TMR) that break a
rule a bound checker watches, each of which must stop the simulation at that rule's assertion.
Each test starts a frame and flips one bit at a point where the rule is live."""

import cocotb

from hk_uart.hk_bench import Bench
from hk_uart.hk_model import DATA_COUNT, DATA_OVR_COUNT, DATA_SAMPLE, DATA_TMR_ERR

SEED = 81
# Long enough for any of the rules to see the upset's effect.
AFTER_CYCLES = 400


async def framing(dut, baud_div=33, period=0):
    bench = Bench(dut, SEED)
    bench.baud_div = baud_div
    # The model predicts each upset's effect and is compared in every cycle; the frames it
    # spoils are left to the checkers.
    bench.scoreboard.enabled = False
    await bench.start()
    bench.period = period
    bench.triggers.add(bench.cycle + 1)
    await bench.run(15)
    assert bench.model.busy
    return bench


async def upset_and_run(bench, reg, bit):
    bench.upset_next(reg, 0, bit)
    await bench.run(AFTER_CYCLES)


async def data_upset_and_run(bench, name, index, bit):
    bench.data_upset_at(bench.cycle + 1, name, index, bit)
    await bench.run(AFTER_CYCLES)


@cocotb.test()
async def trip_framer_mode(dut):
    """Between frames, so that busy stays low and only the state's own rule sees it."""
    bench = await framing(dut)
    await bench.run_until_idle()
    await upset_and_run(bench, "state", bench.prm.byte_idx_w)


@cocotb.test()
async def trip_byte_index(dut):
    bench = await framing(dut)
    await upset_and_run(bench, "state", bench.prm.byte_idx_w - 2)


@cocotb.test()
async def trip_frame_counter(dut):
    bench = await framing(dut)
    await upset_and_run(bench, "fcnt", 3)


@cocotb.test()
async def trip_period_counter(dut):
    bench = await framing(dut, period=1000)
    await upset_and_run(bench, "period", 5)


@cocotb.test()
async def trip_bit_left(dut):
    bench = await framing(dut)
    await upset_and_run(bench, "baud", 4 + 6)          # bit_left[6]


@cocotb.test()
async def trip_divisor(dut):
    bench = await framing(dut)
    await upset_and_run(bench, "baud", 4 + 16 + 4 + 3)  # div[7]


@cocotb.test()
async def trip_bit_step(dut):
    bench = await framing(dut)
    await upset_and_run(bench, "tx", 3)                 # bit_idx[3]


@cocotb.test()
async def trip_shift_register(dut):
    bench = await framing(dut)
    await upset_and_run(bench, "tx", 4 + 1)             # shift[1], the next bit on the line


@cocotb.test()
async def trip_pulse_counter(dut):
    bench = await framing(dut)
    await data_upset_and_run(bench, DATA_COUNT, 0, 1)


@cocotb.test()
async def trip_pulse_sample(dut):
    bench = await framing(dut)
    await data_upset_and_run(bench, DATA_SAMPLE, 0, 0)


@cocotb.test()
async def trip_overrun_counter(dut):
    bench = await framing(dut)
    await data_upset_and_run(bench, DATA_OVR_COUNT, 0, 0)


@cocotb.test()
async def trip_tmr_err(dut):
    bench = await framing(dut)
    await data_upset_and_run(bench, DATA_TMR_ERR, 0, 0)
