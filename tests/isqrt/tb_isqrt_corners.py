"""Directed isqrt tests for the test plan's corners: a stall with the pipeline full and with a
bubble held in each stage, corner values (0, 1, the maximum, squares and their neighbours, the
remainder at its maximum) handed over under back-pressure, and reset with radicands in flight
and during a stall. Besides the bench's slot model and scoreboard, every stage's valid bit is
compared with the slot model in every cycle of these tests."""

import math

import cocotb

from isqrt.sq_bench import Bench, HoldingSource, Sink
from isqrt.sq_model import expected, random_values

def stage_valid_handles(bench):
    """The valid bit of every stage register, stage 1 first (the specification's instance
    names)."""
    stages = getattr(bench.dut.u_pipe, "gen_stage")
    return [stages[k].u_stage.valid_q for k in range(1, bench.params.num_stages + 1)]


async def step_checked(bench, handles, rst_n, item, out_ready):
    """One bench cycle, with each stage's valid bit compared with the slot model's stage slots
    as they stand in this cycle (reset clears them at once)."""
    if rst_n:
        want = [slot is not None for slot in bench.model.stages]
    else:
        want = [False] * bench.params.num_stages
    sample = await bench.step(rst_n, item, out_ready)
    got = [bool(int(handle.value)) for handle in handles]
    assert got == want, (f"bench cycle {sample.cycle}: stage valid bits {got}, slot model "
                         f"{want}")
    return sample


def remainder_max_radicands(params):
    """Radicands x whose scaled value X = x * 4**FRAC_BITS is one below a square, so that the
    remainder is 2*root, its maximum: X + 1 = s**2. With FRAC_BITS F > 0, s = m * 2**(2F-1) +- 1
    gives x = m * (m * 4**(F-1) +- 1); with F = 0, x = s**2 - 1. Small and the largest m."""
    frac, top = params.frac_bits, params.max_radicand
    values = set()
    if frac == 0:
        largest = math.isqrt(top + 1)
        values.update(root * root - 1 for root in (2, 3, 4, largest - 1, largest))
    else:
        scale = 4 ** (frac - 1)
        for sign in (1, -1):
            # x grows with m; the largest m within the range, found by the quadratic's root.
            largest = math.isqrt(top // scale) + 1
            while largest > 0 and largest * (largest * scale + sign) > top:
                largest -= 1
            values.update(m * (m * scale + sign) for m in (1, 2, 3, largest - 1, largest)
                          if m > 0)
    values = sorted(value for value in values if 0 < value <= top)
    for value in values:
        root, rem = expected(value, params)
        assert rem == 2 * root and root > 0, f"{value:#x} is not one below a square when scaled"
    return values


def square_neighbours(params):
    """Squares of small, middle and the largest roots, each with the values one below and one
    above, within the radicand's range."""
    top = params.max_radicand
    largest = math.isqrt(top)
    roots = {1, 2, 3, largest, largest - 1, largest // 2, largest // 3 + 1}
    values = set()
    for root in roots:
        values.update(v for v in (root * root - 1, root * root, root * root + 1) if 0 <= v <= top)
    return sorted(values)


@cocotb.test()
async def stall_every_stage(dut):
    """The pipeline filled at full rate behind a stalled output until in_ready falls, held for
    LATENCY more cycles, then released at full rate; then, for every stage k, a bubble moved to
    stage k and held there by back-pressure: out_ready low from the cycle in which the bubble is
    in stage k - 1 (or offered, for stage 1), so that the skid entry fills at its end and the
    stages hold for the next two cycles."""
    bench = Bench(dut, seed=21)
    await bench.start()
    params = bench.params
    handles = stage_valid_handles(bench)
    source = HoldingSource(bench.items(random_values(params, bench.rng, 8 * params.latency)),
                           bench.rng)

    async def cycle(item, out_ready):
        sample = await step_checked(bench, handles, True, item, out_ready)
        if item is not None and sample.in_ready:
            source.taken()
        return sample

    # Full pipeline: offers in every cycle, out_ready low from the first result on.
    filled = None
    for index in range(3 * params.latency):
        sample = await cycle(source.offer(), False)
        if sample.in_valid and not sample.in_ready:
            filled = index
            break
    # The first result is held on the outputs from cycle LATENCY, the second enters the skid
    # entry at that cycle's end, and the full buffer drops in_ready in the cycle after.
    assert filled == params.latency + 1, (f"in_ready fell in cycle {filled} of the fill, "
                                          f"expected LATENCY + 1 = {params.latency + 1}")
    assert all(int(handle.value) for handle in handles), "a stage was empty in a full stall"
    for _ in range(params.latency):
        sample = await cycle(source.offer(), False)
        assert sample.out_valid and not sample.in_ready, "the full pipeline did not hold"
    for _ in range(2 * params.latency):
        await cycle(source.offer(), True)

    # A bubble held in each stage in turn: LATENCY full-rate cycles, one cycle without an
    # offer, k - 1 more with offers, out_ready low from the last of them on, and two cycles of
    # the held pipeline with the bubble in stage k.
    for stage in range(1, params.num_stages + 1):
        await bench.drain()
        source = HoldingSource(bench.items(random_values(params, bench.rng, 4 * params.latency)),
                               bench.rng)
        for _ in range(params.latency):
            await cycle(source.offer(), True)
        for index in range(stage + 2):
            sample = await cycle(source.offer() if index else None, index < stage - 1)
            if index < stage:
                continue
            assert sample.out_valid and not sample.in_ready, f"stage {stage}: no stall"
            held = [int(handle.value) for handle in handles]
            assert held[stage - 1] == 0 and sum(held) == params.num_stages - 1, \
                f"stage {stage}: bubble not held there, stage valid bits {held}"
        while not source.done:
            await cycle(source.offer(), True)
    await bench.drain()
    assert not bench.board.accepted
    bench.log("stall_every_stage", f"; a bubble held in each of {params.num_stages} stages")


@cocotb.test()
async def corner_values_held(dut):
    """0, 1, the maximum, squares and squares +-1, and radicands whose remainder is at its
    maximum (2*root) when scaled by 4**FRAC_BITS: back to back at full rate, then each result
    held by back-pressure for one to three cycles before it is taken."""
    bench = Bench(dut, seed=22)
    await bench.start()
    params = bench.params
    handles = stage_valid_handles(bench)
    top = params.max_radicand
    rem_max = remainder_max_radicands(params)
    values = sorted({0, 1, top} | set(square_neighbours(params)) | set(rem_max))
    held = 0
    for round_index in range(2):
        source = HoldingSource(bench.items(values), bench.rng)
        hold_left = 0
        while not source.done or bench.board.accepted:
            ready, new_result = True, False
            if round_index == 1 and bench.model.out_item is not None:
                # A result new in the coming cycle is held for one to three cycles, then taken.
                last = bench.previous
                new_result = last is None or not last.out_valid or last.out_ready
                if new_result:
                    hold_left = bench.rng.randint(1, 3)
                ready = hold_left == 0
                hold_left = max(0, hold_left - 1)
            sample = await step_checked(bench, handles, True, source.offer(), ready)
            if new_result:
                assert sample.out_valid and not sample.out_ready, "a new result was not held"
                held += 1
            if sample.in_valid and sample.in_ready:
                source.taken()
        await bench.drain()
    delivered = bench.board.delivered
    assert delivered == 2 * len(values), f"{delivered} results for {2 * len(values)} radicands"
    assert held == len(values), f"{held} results held by back-pressure, not {len(values)}"
    bench.log("corner_values_held", f"; {len(values)} values twice, {len(rem_max)} with the "
              f"remainder at its maximum")


@cocotb.test()
async def reset_in_flight(dut):
    """Reset with some radicands in flight, with the pipeline full and stalled, and again in the
    cycle right after a release: every valid bit clears at once, in_ready stays low until cycle
    0, the radicands in flight are discarded, and new ones come out as the model says."""
    bench = Bench(dut, seed=23)
    await bench.start()
    params = bench.params
    handles = stage_valid_handles(bench)

    async def offer_cycles(source, count, out_ready):
        for _ in range(count):
            sample = await step_checked(bench, handles, True, source.offer(), out_ready)
            if sample.in_valid and sample.in_ready:
                source.taken()

    async def reset(cycles):
        """Reset for cycles cycles, then the cycle that releases it, with an offer that must
        not be taken there; returns the radicands in flight and that offer, which the next
        source keeps up until it is taken."""
        in_flight = len(bench.board.accepted)
        discarded = bench.board.discarded
        for _ in range(cycles):
            sample = await step_checked(bench, handles, False, None, bench.rng.random() < 0.5)
            assert not sample.in_ready and not sample.out_valid, "in_ready or out_valid in reset"
        assert bench.board.discarded - discarded == in_flight
        item = bench.items([bench.rng.getrandbits(params.radicand_w)])[0]
        sample = await step_checked(bench, handles, True, item, True)
        assert not sample.in_ready, "in_ready high in the cycle releasing reset"
        return in_flight, item

    def next_source(count, carried, offer_share=1.0):
        source = HoldingSource(bench.items(random_values(params, bench.rng, count)), bench.rng,
                               offer_share=offer_share)
        source.pending = carried
        return source

    flights, carried = [], None
    for partial in sorted({1, params.latency // 2, params.latency - 1} - {0}):
        await offer_cycles(next_source(partial, carried), partial, True)
        in_flight, carried = await reset(1)
        flights.append(in_flight)
    # Full and stalled.
    await offer_cycles(next_source(2 * params.latency, carried), 2 * params.latency, False)
    assert bench.previous.out_valid and not bench.previous.in_ready, "the pipeline did not fill"
    assert all(int(handle.value) for handle in handles), "a stage was empty in a full stall"
    in_flight, carried = await reset(2)
    flights.append(in_flight)
    # The scoreboard counts the result held at the outputs as presented: the stages and the
    # skid entry hold the rest.
    assert in_flight == params.num_stages + 1, f"{in_flight} in flight in the full stall"
    # Reset again right after cycle 0, which takes the carried offer.
    await offer_cycles(next_source(0, carried), 1, True)
    in_flight, carried = await reset(1)
    flights.append(in_flight)
    # Traffic after the resets comes out as the model says.
    await bench.run(next_source(5 * params.latency, carried, 0.8),
                    Sink(bench.rng, "random", share=0.6))
    await bench.drain()
    assert all(flights), f"radicands in flight at each reset: {flights}"
    bench.log("reset_in_flight", f"; radicands in flight at the resets: {flights}")
