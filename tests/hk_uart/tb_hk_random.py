"""hk_uart random traffic on fixed seeds: housekeeping words changing in every cycle, pulse
trains of every kind, random triggers, periods and divisors (changed at random times, frames in
flight among them), against the model in every cycle; every frame decoded from the line and
checked by the scoreboard against the words, pulses and overruns the bench drove."""

import cocotb

from hk_uart.hk_bench import Bench
from hk_uart.pulses import PulseTrain

# Divisors of two to seven cycles a bit, with and without a fraction, and below the minimum.
DIVISORS = (0, 31, 32, 33, 40, 47, 48, 63, 64, 85, 100, 111)


async def random_traffic(dut, seed, cycles, trigger_chance, pulse_mode, period_chance,
                         change_chance=0.002):
    bench = Bench(dut, seed)
    rng = bench.rng
    bench.baud_div = rng.choice(DIVISORS)
    await bench.start()
    prm = bench.prm
    bench.pulse_source = PulseTrain(prm.num_pulse, pulse_mode, probability=[
        rng.choice([0.01, 0.1, 0.5, 0.9]) for _ in range(prm.num_pulse)], seed=seed + 1)
    bench.trigger_source = lambda cycle: rng.random() < trigger_chance
    for _ in range(cycles):
        bench.hk = [rng.getrandbits(16) for _ in range(prm.num_hk)]
        if rng.random() < change_chance:
            bench.baud_div = rng.choice(DIVISORS)
        if rng.random() < change_chance:
            bench.period = rng.choice([0, 0, 1, 7, 300, 900, 2000, rng.getrandbits(prm.period_w)])
            if rng.random() > period_chance:
                bench.period = 0
        await bench.step()
    bench.trigger_source = None
    bench.pulse_source = None
    bench.period = 0
    await bench.run_until_idle()
    frames = bench.scoreboard.frames
    pulses = [sum(words[prm.num_hk + index] for _, _, words, _ in frames)
              for index in range(prm.num_pulse)]
    overruns = sum(words[-1] for _, _, words, _ in frames)
    dut._log.info("random traffic, seed %d: %d cycles, %d frames decoded, pulses sent %s, "
                  "%d overruns sent", seed, bench.compared, len(frames), pulses, overruns)
    assert len(frames) >= 3
    return bench


@cocotb.test()
async def random_mixed(dut):
    """Frequent triggers (overruns), random pulses, periods now and then."""
    bench = await random_traffic(dut, 41, 25_000, 0.01, "random", 0.5)
    assert sum(words[-1] for _, _, words, _ in bench.scoreboard.frames) > 0


@cocotb.test()
async def random_bursts(dut):
    """Rare triggers, pulse bursts on every input, the period mostly in charge."""
    await random_traffic(dut, 42, 25_000, 0.0005, "bursts", 0.9)


@cocotb.test()
async def random_every_cycle_pulses(dut):
    """Pulses in every cycle on every input with triggers and periods: counts saturate at the
    narrow counter widths."""
    await random_traffic(dut, 43, 15_000, 0.003, "every", 0.5)
