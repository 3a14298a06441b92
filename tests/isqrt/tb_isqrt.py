"""cocotb tests of isqrt: values against math.isqrt at full rate, the specification's
back-pressure diagram, random back-pressure and input gaps, and reset in mid-stream. Every cycle
is checked against the cycle-accurate model; every result's latency against the Latency
section's rule, and at full rate against LATENCY."""

import cocotb

from isqrt.sq_bench import Bench, HoldingSource, Sink, full_rate_throughput
from isqrt.sq_model import BACK_PRESSURE_DIAGRAM, Item, corner_values, expected, random_values

NUM_RANDOM = 4000
NUM_HANDSHAKE_PHASES = 40


async def full_rate(bench, radicands, name):
    """Offer one radicand per cycle with out_ready high: every one is taken at once and, after
    LATENCY cycles, one result per cycle comes out."""
    items = bench.items(radicands)
    before = len(bench.board.latencies)
    samples = await bench.run(HoldingSource(items, bench.rng), Sink(bench.rng, "always"),
                              cycles=len(items))
    assert all(sample.in_valid and sample.in_ready for sample in samples), \
        f"{name}: a radicand offered at full rate waited for in_ready"
    await bench.drain()
    latencies = set(bench.board.latencies[before:])
    assert latencies == {bench.params.latency}, \
        f"{name}: latencies {sorted(latencies)} at full rate, not LATENCY {bench.params.latency}"
    throughput = full_rate_throughput(samples, bench.params.latency)
    assert throughput == 1.0, f"{name}: {throughput} results per cycle at full rate, not 1"
    bench.log(name, f"; full-rate throughput {throughput:.3f} results per cycle over "
              f"{len(samples) - bench.params.latency} cycles")


@cocotb.test()
async def all_radicands(dut):
    """Every radicand of the build (meant for RADICAND_W 16), shuffled, back to back."""
    bench = Bench(dut, seed=11)
    assert bench.params.radicand_w <= 16, "exhaustive only at the narrow widths"
    await bench.start()
    radicands = list(range(1 << bench.params.radicand_w))
    bench.rng.shuffle(radicands)
    await full_rate(bench, radicands, "all_radicands")
    assert bench.board.delivered == 1 << bench.params.radicand_w


@cocotb.test()
async def corner_values_full_rate(dut):
    """0, 1, maximum, powers of two, squares and squares +-1, back to back, then again with
    random back-pressure and gaps."""
    bench = Bench(dut, seed=12)
    await bench.start()
    corners = corner_values(bench.params)
    await full_rate(bench, corners, "corner_values_full_rate")
    source = HoldingSource(bench.items(corners), bench.rng, offer_share=0.7)
    await bench.run(source, Sink(bench.rng, "random", share=0.6))
    await bench.drain()
    assert bench.board.delivered == 2 * len(corners)
    bench.log("corner_values_full_rate", f"; {len(corners)} corner values twice")


@cocotb.test()
async def random_values_full_rate(dut):
    """Random radicands, full range and of random bit lengths, back to back."""
    bench = Bench(dut, seed=13)
    await bench.start()
    await full_rate(bench, random_values(bench.params, bench.rng, NUM_RANDOM),
                    "random_values_full_rate")
    assert bench.board.delivered == NUM_RANDOM


@cocotb.test()
async def back_pressure_diagram(dut):
    """The Handshake section's example, cycle for cycle (LATENCY 3: RADICAND_W 16,
    BITS_PER_CYCLE 4, FRAC_BITS 0): in_ready, out_valid and the outputs, and inside the block
    both stages' valid bits and the skid entry's."""
    bench = Bench(dut, seed=14)
    assert bench.params.latency == 3, "the diagram is drawn for LATENCY 3"
    await bench.start()
    rows = BACK_PRESSURE_DIAGRAM
    names = "ABCDEF"
    radicands = bench.rng.sample(range(1 << bench.params.radicand_w), len(names))
    items = {name: Item(radicand=radicand, tag=0xA + index, seq=index)
             for index, (name, radicand) in enumerate(zip(names, radicands))}
    stages = [dut.u_pipe.gen_stage[k].u_stage.valid_q for k in (1, 2)]
    for cycle, (data, ready) in enumerate(zip(rows["in_data"], rows["out_ready"])):
        sample = await bench.step(True, items.get(data), ready == "1")
        assert int(sample.in_ready) == int(rows["in_ready"][cycle]), f"cycle {cycle}: in_ready"
        assert int(sample.out_valid) == int(rows["out_valid"][cycle]), f"cycle {cycle}: out_valid"
        for stage, (handle, row) in enumerate(zip(stages, ("stage_1", "stage_2")), 1):
            assert int(handle.value) == int(rows[row][cycle] != "."), \
                f"cycle {cycle}: stage {stage}"
        skid = int(dut.u_fix.skid_valid_q.value)
        assert skid == int(rows["skid"][cycle] != "."), f"cycle {cycle}: skid entry"
        name = rows["out_data"][cycle]
        if name != ".":
            want = expected(items[name].radicand, bench.params) + (items[name].tag,)
            assert sample.result == want, f"cycle {cycle}: {sample.result}, not {name}'s {want}"
    assert bench.board.delivered == len(names)
    bench.log("back_pressure_diagram")


@cocotb.test()
async def throughput_after_back_pressure(dut):
    """The Latency section's throughput: with a radicand offered in every cycle, in_ready stays
    high through the first cycle of out_ready low and falls only once the buffer holds two
    results; when out_ready is high again, in_ready is high from the next cycle on and a result
    is handed over in every cycle. Repeated with holds of one to LATENCY cycles."""
    bench = Bench(dut, seed=17)
    await bench.start()
    params = bench.params
    holds = list(range(1, params.latency + 1)) * 2
    # An offer in every cycle of the run: one radicand per cycle at most.
    num_cycles = 2 * params.latency + sum(hold + 2 * params.latency for hold in holds)
    source = HoldingSource(bench.items(random_values(params, bench.rng, num_cycles + 1)),
                           bench.rng)

    async def cycle(out_ready):
        sample = await bench.step(True, source.offer(), out_ready)
        if sample.in_valid and sample.in_ready:
            source.taken()
        return sample

    for _ in range(2 * params.latency):
        await cycle(True)
    handed, window = 0, 0
    for hold in holds:
        for index in range(hold):
            sample = await cycle(False)
            assert sample.out_valid, "the buffer ran empty at full rate"
            assert sample.in_ready == (index == 0), \
                f"hold cycle {index}: in_ready {int(sample.in_ready)} with the buffer " \
                f"{'full' if index else 'holding one'}"
        for index in range(2 * params.latency):
            sample = await cycle(True)
            assert sample.out_valid, f"release cycle {index}: no result on the outputs"
            assert sample.in_ready == (index > 0), \
                f"release cycle {index}: in_ready {int(sample.in_ready)}"
            handed += int(sample.out_valid and sample.out_ready)
            window += 1
    assert handed == window, f"{handed} results in {window} cycles with out_ready high"
    await bench.drain()
    bench.log("throughput_after_back_pressure", f"; {handed} results in {window} cycles with "
              "out_ready high after holds of 1 to LATENCY cycles")


@cocotb.test()
async def random_handshake(dut):
    """Phases of random input gaps and back-pressure: random, bursty, none, and long stalls that
    fill the pipeline; in phases at full rate, in_ready high from the second cycle on (from the
    first unless the buffer started full) and one result per cycle once LATENCY cycles in (one
    more if the first cycle waited)."""
    bench = Bench(dut, seed=15)
    await bench.start()
    params = bench.params
    pool = random_values(params, bench.rng, 3000) + corner_values(params)
    bench.rng.shuffle(pool)
    source = HoldingSource(bench.items(pool), bench.rng)
    sink_kinds = [("random", 0.5), ("random", 0.9), ("random", 0.1), ("bursts", 0.5),
                  ("bursts", 0.8), ("never", 0), ("always", 1)]
    full_rate_phases, throughputs = 0, []
    for phase in range(NUM_HANDSHAKE_PHASES):
        kind, share = sink_kinds[phase % len(sink_kinds)]
        source.offer_share = bench.rng.choice([1.0, 1.0, 0.8, 0.5, 0.2])
        if phase % 5 == 4:
            kind, share, source.offer_share = "always", 1, 1.0
        length = 3 * params.latency if kind == "never" else bench.rng.randint(20, 120)
        if kind == "always":
            # Long enough to measure the throughput past the first LATENCY + 1 cycles.
            length = max(length, 2 * params.latency + 2)
        samples = await bench.run(source, Sink(bench.rng, kind, share), cycles=length)
        if kind == "never":
            assert not samples[-1].in_ready and samples[-1].out_valid, \
                "a long stall did not fill the pipeline"
        if kind == "always" and source.offer_share == 1.0:
            # The buffer may hold two results from the phase before: in_ready is then low in
            # the phase's first cycle, and high from the next on (the Latency section).
            waited = not samples[0].in_ready
            assert all(sample.in_valid and sample.in_ready for sample in samples[1:]), \
                "a radicand waited with out_ready high"
            throughput = full_rate_throughput(samples, params.latency + int(waited))
            assert throughput == 1.0, f"phase {phase}: {throughput} results per cycle, not 1"
            throughputs.append(throughput)
            full_rate_phases += 1
    source.offer_share = 0.7
    await bench.run(source, Sink(bench.rng, "random", share=0.5))
    await bench.drain()
    assert bench.board.delivered == len(pool)
    assert full_rate_phases >= NUM_HANDSHAKE_PHASES // 5
    bench.log("random_handshake", f"; {full_rate_phases} full-rate phases, throughput "
              f"{min(throughputs):.3f} results per cycle in each")


@cocotb.test()
async def reset_mid_stream(dut):
    """Reset of one to three cycles at random points under random traffic (with stalls, with the
    pipeline full, in the cycle after a release): radicands in flight are discarded, nothing from
    before a reset comes out after it, and the block restarts empty."""
    bench = Bench(dut, seed=16)
    await bench.start()
    params = bench.params
    pool = random_values(params, bench.rng, 2500)
    source = HoldingSource(bench.items(pool), bench.rng, offer_share=0.8)
    resets_with_work = []

    # A reset every 4 * LATENCY + 40 cycles on average: often enough to catch work in flight,
    # rare enough that most radicands get through.
    reset_share = 1 / (4 * params.latency + 40)

    def resets(active_bench):
        if active_bench.rng.random() >= reset_share:
            return 0
        if active_bench.board.accepted:
            resets_with_work.append(len(active_bench.board.accepted))
        return active_bench.rng.randint(1, 3)

    sink = Sink(bench.rng, "bursts", share=0.6, max_burst=2 * params.latency)
    await bench.run(source, sink, resets=resets)
    await bench.drain()
    delivered, discarded = bench.board.delivered, bench.board.discarded
    assert len(resets_with_work) >= 10, f"only {len(resets_with_work)} resets hit work in flight"
    assert discarded > 0
    assert delivered + discarded <= len(pool) and delivered > len(pool) // 3
    bench.log("reset_mid_stream", f"; {len(resets_with_work)} resets with up to "
              f"{max(resets_with_work)} radicands in flight")
