"""hk_uart bit timing at 50 MHz: one frame at each of 9,600, 57,600, 115,200 and 230,400 baud
(or those of them the pytest file names for this build) with the specification's divisors, decoded by the receiver model; the rate it measures over the
frame within 0.5 % of nominal, and every bit between two transitions I or I + 1 cycles long, a
jitter of at most one cycle. The bench compares every output in every cycle (skipping the quiet
middle of each bit, where an edge monitor shows that nothing changed)."""

import json
import os

import cocotb

from hk_uart.hk_bench import CLOCK_HZ, Bench

SEED = 31
RATE_TOLERANCE = 0.005
JITTER_CYCLES = 1
BAUD_RATES = (9_600, 57_600, 115_200, 230_400)


def baud_rates_of_run():
    """The rates this run measures, as the pytest file chose them (all by default)."""
    return json.loads(os.environ.get("NS_HK_BAUD_RATES", json.dumps(BAUD_RATES)))


def divisor(baud):
    return round(16 * CLOCK_HZ / baud)


@cocotb.test()
async def baud_rates(dut):
    bench = Bench(dut, SEED)
    await bench.start()
    prm = bench.prm
    # Alternating bits in the housekeeping words put a transition at every bit boundary.
    bench.hk = [0x5555] * prm.num_hk
    for baud in baud_rates_of_run():
        div = divisor(baud)
        bench.baud_div = div
        # Three pulses on every input before the frame, which counts them.
        bench.pulse_source = iter(lambda: (1 << prm.num_pulse) - 1, None)
        await bench.run(3)
        bench.pulse_source = None
        frame, _, words, receiver = await bench.frame()
        assert frame.div == div and words[:prm.num_hk] == bench.hk
        assert words[prm.num_hk:prm.num_hk + prm.num_pulse] == [3] * prm.num_pulse
        nominal = CLOCK_HZ / baud
        measured = receiver.measured_bit_cycles()
        # The rate's error: a bit shorter than nominal is a rate above it.
        error = nominal / measured - 1
        lengths = receiver.bit_lengths()
        jitter = max(lengths) - min(lengths)
        dut._log.info("%d baud: divisor %d, %.4f cycles a bit measured over %d characters "
                      "(nominal %.4f): rate %+.4f %% against %d baud; %d bits measured, %d to %d "
                      "cycles, jitter %d", baud, div, measured, len(receiver.characters),
                      nominal, 100 * error, baud, len(lengths), min(lengths), max(lengths),
                      jitter)
        assert abs(error) < RATE_TOLERANCE, f"{baud} baud: {100 * error:+.4f} %"
        assert jitter <= JITTER_CYCLES, f"{baud} baud: bit lengths {min(lengths)}..{max(lengths)}"
        # Each 0x55 byte has a transition at every bit boundary of its character.
        assert len(lengths) >= 9 * 2 * prm.num_hk
    dut._log.info("baud rates: %d cycles compared, %d skipped", bench.compared, bench.skipped)
