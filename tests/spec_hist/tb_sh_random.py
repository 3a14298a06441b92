"""spec_hist random event streams on fixed seeds against the model and the plain tally: a
uniform spread of values (under- and overflow included), a narrow peak, bursts on one bin and
dense repeats, each at one event per cycle (throughput measured: every offered event accepted
in the cycle it is offered, none lost) and with random gaps, random period_end strobes and
random back-pressure on the readout."""

import random

import cocotb

from spec_hist import sh_stim
from spec_hist.sh_bench import Bench, params


def stream(kind, rng, bench, count):
    prm = bench.params
    num_bins = prm.num_bins
    return {
        "uniform": lambda: sh_stim.uniform_values(rng, bench.mapping, count),
        "peak": lambda: sh_stim.narrow_peak(rng, num_bins, count, rng.randrange(num_bins),
                                            rng.choice([0.7, 2.0, 6.0])),
        "bursts": lambda: sh_stim.bursts_on_one_bin(rng, num_bins, count,
                                                    rng.randrange(num_bins)),
        "pairs": lambda: sh_stim.pairs_at_distance(rng, num_bins, 6, count),
    }[kind]()


async def random_run(dut, kind, seed, count, gap_prob, ready_prob, strobe_prob):
    rng = random.Random(seed)
    prm = params()
    offset = rng.randrange(1, 1 << (prm.value_w - 3)) if kind == "uniform" else 0
    shift = rng.randrange(0, 3) if kind == "uniform" else 0
    bench = Bench(dut, seed, offset=offset, shift=shift)
    await bench.start()
    await bench.until_accum()
    bench.consumer.ready_prob = ready_prob
    bench.period_end_fn = lambda b: int(rng.random() < strobe_prob)
    bench.feed(stream(kind, rng, bench, count), gap_prob=gap_prob)
    start = bench.cycle
    await bench.drain()
    bench.period_end_fn = None
    cycles = bench.cycle - start
    assert len(bench.accepted) == count, f"{len(bench.accepted)} of {count} events accepted"
    assert bench.stall_cycles == 0, f"in_ready low in {bench.stall_cycles} offered cycles"
    assert bench.readout_checks == len(bench.readouts) and bench.readout_checks >= 2
    total = sum(sum(word for _, word, _, _ in readout[8:]) for readout in bench.readouts)
    heads = [[word for _, word, _, _ in readout[:8]] for readout in bench.readouts]
    events = sum(head[2] for head in heads)
    outside = sum(head[3] + head[4] + head[5] for head in heads)
    assert events == count and total + outside == count, \
        f"{count} events in, {events} in the headers, {total} in bins + {outside} outside"
    bench.log("%s: %d events over %d cycles (offset %d, shift %d, gaps %.0f %%), %d periods; "
              "%.3f events accepted per cycle; none lost or doubled", kind, count,
              cycles, offset, shift, 100 * gap_prob, len(bench.readouts), bench.throughput())
    return bench


@cocotb.test()
async def uniform_full_rate(dut):
    bench = await random_run(dut, "uniform", 401, 8000, 0.0, 0.8, 0.0005)
    assert bench.throughput() == 1.0


@cocotb.test()
async def peak_full_rate(dut):
    bench = await random_run(dut, "peak", 402, 8000, 0.0, 1.0, 0.0005)
    assert bench.throughput() == 1.0


@cocotb.test()
async def bursts_full_rate(dut):
    bench = await random_run(dut, "bursts", 403, 8000, 0.0, 0.5, 0.0005)
    assert bench.throughput() == 1.0


@cocotb.test()
async def pairs_full_rate(dut):
    bench = await random_run(dut, "pairs", 404, 8000, 0.0, 0.9, 0.001)
    assert bench.throughput() == 1.0


@cocotb.test()
async def uniform_with_gaps(dut):
    await random_run(dut, "uniform", 405, 5000, 0.3, 0.6, 0.002)


@cocotb.test()
async def peak_with_gaps(dut):
    await random_run(dut, "peak", 406, 5000, 0.2, 0.3, 0.002)


@cocotb.test()
async def bursts_with_gaps(dut):
    await random_run(dut, "bursts", 407, 5000, 0.5, 0.7, 0.003)
