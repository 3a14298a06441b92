"""spec_hist upsets against the model, every output compared in every cycle: single and double
bit errors in the bin RAMs at random bins and moments (the accumulating bank, a bin in flight,
the bank being read out), every correction, restart and report predicted; single-replica upsets
in every bit of both TMR registers at random moments in every state (no output changes but
tmr_err in the next cycle)."""

import random

import cocotb

from spec_hist import sh_stim
from spec_hist.sh_bench import CTRL_TMR, RO_TMR, Bench, params, tmr_registers
from spec_hist.sh_model import ACCUM, CLEAR, DRAIN, READOUT, header_fields


def in_flight_bins(model):
    """(bank, bin) of the in-range tokens in the pipeline now."""
    tokens = []
    if model.m_stage is not None and model.m_stage.kind == 0:
        tokens.append((model.m_stage.bank, model.m_stage.bin))
    for stage in (model.d_stage, model.c_stage, model.w_stage, model.h1_stage):
        if stage is not None:
            tokens.append((stage.bank, stage.bin))
    return tokens


def pick_target(bench, rng, hot_bins):
    """A word to upset: a bin in flight, a hot bin of the accumulating bank, or a bin of the
    readout bank not yet read."""
    model = bench.model
    prm = bench.params
    choice = rng.random()
    flight = in_flight_bins(model)
    if choice < 0.35 and flight:
        return rng.choice(flight), "in flight"
    if choice < 0.75:
        return (model.acc_bank, rng.choice(hot_bins)), "accumulating"
    if model.state == READOUT:
        first = max(0, model.ro_issue - 8 + 1)
        if first < prm.num_bins:
            return (model.ro_bank, rng.randrange(first, prm.num_bins)), "readout"
    return (rng.randrange(2), rng.randrange(prm.num_bins)), "anywhere"


async def sram_upset_run(dut, seed, bit_counts, num_upsets, gap_prob=0.0):
    rng = random.Random(seed)
    bench = Bench(dut, seed)
    prm = bench.params
    # Restarts lose counts on purpose: only the model predicts them.
    bench.tally_check = 2 not in bit_counts
    await bench.start()
    await bench.until_accum()
    hot_bins = rng.sample(range(prm.num_bins), min(12, prm.num_bins))
    bins = (rng.choice(hot_bins) if rng.random() < 0.8 else rng.randrange(prm.num_bins)
            for _ in range(10 ** 9))
    bench.feed(bins, gap_prob=gap_prob)
    bench.consumer.ready_prob = 0.7
    bench.period_end_fn = lambda b: int(rng.random() < 0.004)
    kinds = {}
    for _ in range(num_upsets):
        await bench.run(rng.randrange(1, 12))
        for _ in range(20):
            (bank, bin_index), kind = pick_target(bench, rng, hot_bins)
            # A second upset of a word not yet rewritten would add up to an error beyond the
            # code's reach (two singles make a double, two doubles may alias): one per word.
            if (bank, bin_index) not in bench.upset_words:
                break
        else:
            continue
        bits = rng.sample(range(prm.code_w), rng.choice(bit_counts))
        bench.flip_at(bench.cycle, bank, bin_index, bits)
        kinds[kind] = kinds.get(kind, 0) + 1
    await bench.run(20)
    bench.period_end_fn = None
    await bench.drain(finish_source=False)
    # And once more, so that the readout-path errors of the last readout reach a header.
    bench.period_end_at.add(bench.cycle)
    await bench.run(1)
    await bench.until_accum()
    heads = [header_fields([word for _, word, _, _ in readout]) for readout in bench.readouts]
    reported = {"corrected": 0, "uncorrectable": 0}
    for _, kind, _, _ in bench.reports:
        reported[kind] += 1
    acc_corr = sum(head["acc_corr"] for head in heads)
    acc_uncorr = sum(head["acc_uncorr"] for head in heads)
    ro_corr = sum(head["ro_corr"] for head in heads)
    ro_uncorr = sum(head["ro_uncorr"] for head in heads)
    flagged = sum(flag for readout in bench.readouts for _, _, flag, _ in readout)
    bench.log("%d upsets of %s bits (%s): %d corrected and %d uncorrectable reports; headers: "
              "accumulation %d/%d, readout %d/%d; %d words flagged; %d periods", bench.upsets_done,
              bit_counts, kinds, reported["corrected"], reported["uncorrectable"], acc_corr,
              acc_uncorr, ro_corr, ro_uncorr, flagged, len(heads))
    assert bench.upsets_done >= num_upsets * 0.9
    # The header counts are the reports of their period (the last one may still be open).
    assert acc_corr <= reported["corrected"] and acc_uncorr <= reported["uncorrectable"]
    assert ro_uncorr <= flagged
    return bench, reported, ro_corr, ro_uncorr, flagged


@cocotb.test()
async def sram_single_bit_upsets(dut):
    bench, reported, ro_corr, _, flagged = await sram_upset_run(dut, 501, [1], 300)
    assert reported["corrected"] > 20 and reported["uncorrectable"] == 0 and flagged == 0
    assert ro_corr > 0
    assert bench.readout_checks >= 2


@cocotb.test()
async def sram_double_bit_upsets(dut):
    _, reported, _, ro_uncorr, flagged = await sram_upset_run(dut, 502, [2], 300)
    assert reported["uncorrectable"] > 20 and reported["corrected"] == 0
    assert flagged > 0 and ro_uncorr > 0


@cocotb.test()
async def sram_mixed_upsets_with_gaps(dut):
    _, reported, _, _, _ = await sram_upset_run(dut, 503, [1, 2], 300, gap_prob=0.3)
    assert reported["uncorrectable"] > 5 and reported["corrected"] > 5


@cocotb.test()
async def sram_upset_every_bit_of_one_word(dut):
    """Every single-bit and a spread of double-bit patterns in one hot bin, each read by the
    accumulation path: each single corrected, each double a restart at one."""
    bench = Bench(dut, 504)
    prm = bench.params
    await bench.start()
    await bench.until_accum()
    rng = random.Random(504)
    target = 3
    patterns = [[bit] for bit in range(prm.code_w)]
    patterns += [sorted(rng.sample(range(prm.code_w), 2)) for _ in range(prm.code_w)]
    bench.tally_check = False
    for bits in patterns:
        bench.feed([target] * 3 + [target + 1])
        await bench.run(12)
        bank = bench.model.acc_bank
        bench.flip_at(bench.cycle, bank, target, bits)
        bench.feed([target])
        await bench.run(8)
        kinds = [kind for _, kind, _, bin_index in bench.reports[-1:] if bin_index == target]
        assert kinds == ["corrected" if len(bits) == 1 else "uncorrectable"], \
            f"bits {bits}: reports {bench.reports[-2:]}"
    await bench.drain(finish_source=False)
    assert len(bench.reports) == len(patterns)


@cocotb.test()
async def tmr_replica_upsets_every_bit(dut):
    """A single-replica upset in every bit of both TMR registers, twice, at random moments in
    every state (the clear after a reset, accumulation, drain, readout with back-pressure):
    every output as the model without upsets predicts, tmr_err high in the next cycle."""
    prm = params()
    assert prm.tmr_ctrl == 1, "needs TMR_CTRL = 1"
    rng = random.Random(505)
    bench = Bench(dut, 505)
    await bench.start()
    bench.consumer.ready_prob = 0.6
    bench.feed(sh_stim.pairs_at_distance(rng, prm.num_bins, 5, 10 ** 9), gap_prob=0.1)
    targets = [(path, bit) for path, width in tmr_registers(prm).items()
               for bit in range(width)] * 2
    rng.shuffle(targets)
    states = {}
    groups = {state: targets[index::4] for index, state in enumerate((CLEAR, ACCUM, DRAIN,
                                                                      READOUT))}

    def upset(path, bit):
        bench.replica_upset_at(bench.cycle, path, rng.randrange(3), bit)
        states[bench.model.state] = states.get(bench.model.state, 0) + 1

    # CLEAR, right after a reset; then ACCUM without a period end.
    await bench.reset(rng.randrange(1, 3))
    await bench.run(2)
    for path, bit in groups[CLEAR]:
        await bench.run(rng.randrange(1, 4))
        upset(path, bit)
    await bench.until_accum()
    for path, bit in groups[ACCUM]:
        await bench.run(rng.randrange(1, 12))
        upset(path, bit)
    # DRAIN lasts DRAIN_CYCLES: two upsets in each, then READOUT (back-pressure on) with gaps.
    drain = groups[DRAIN]
    for pair in range(0, len(drain), 2):
        await bench.until_accum()
        bench.period_end_at.add(bench.cycle + rng.randrange(3))
        await bench.until_state(DRAIN)
        upset(*drain[pair])
        if pair + 1 < len(drain):
            await bench.run(rng.randrange(1, 3))
            upset(*drain[pair + 1])
    await bench.until_accum()
    bench.period_end_at.add(bench.cycle)
    await bench.until_state(READOUT)
    for path, bit in groups[READOUT]:
        await bench.run(rng.randrange(1, 12))
        if bench.model.state != READOUT:
            await bench.until_accum()
            bench.period_end_at.add(bench.cycle)
            await bench.until_state(READOUT)
        upset(path, bit)
    await bench.run(5)
    await bench.drain(finish_source=False)
    assert bench.replica_upsets_done == len(targets)
    assert {CLEAR, ACCUM, DRAIN, READOUT} <= set(states), states
    bench.log("%d replica upsets (%d bits of %s and %s, twice) in states %s", len(targets),
              len(targets) // 2, CTRL_TMR, RO_TMR, states)


@cocotb.test()
async def tmr_two_replicas_different_cycles(dut):
    """Two replicas of one bit upset in different cycles never add up (voter refresh)."""
    prm = params()
    assert prm.tmr_ctrl == 1, "needs TMR_CTRL = 1"
    rng = random.Random(506)
    bench = Bench(dut, 506)
    await bench.start()
    await bench.until_accum()
    bench.feed(sh_stim.uniform_bins(rng, prm.num_bins, 10 ** 9))
    bench.period_end_fn = lambda b: int(rng.random() < 0.003)
    for path, width in tmr_registers(prm).items():
        for bit in range(width):
            replicas = rng.sample(range(3), 2)
            cycle = bench.cycle + 1
            bench.replica_upset_at(cycle, path, replicas[0], bit)
            bench.replica_upset_at(cycle + rng.randrange(1, 3), path, replicas[1], bit)
            await bench.run(5)
    bench.period_end_fn = None
    await bench.drain(finish_source=False)


@cocotb.test()
async def single_error_in_saturated_bin(dut):
    """A single-bit error in the word of a saturated bin, read by the accumulation path: the
    count stays at the maximum and the event counts as saturated, and the correction is
    reported (corr_pulse with bank and bin) and counted in header word 6 all the same."""
    bench = Bench(dut, 509)
    prm = bench.params
    assert prm.count_max < 100000, "needs a short bin counter to saturate"
    await bench.start()
    await bench.until_accum()
    bench.feed(sh_stim.same_bin(3, prm.count_max + 5))
    await bench.drain(end_period=False)
    bench.flip_at(bench.cycle, bench.model.acc_bank, 3, [2])
    await bench.run(2)
    bench.feed([3])
    await bench.drain()
    head = header_fields([word for _, word, _, _ in bench.readouts[-1]])
    words = [word for _, word, _, _ in bench.readouts[-1]]
    assert (head["saturated"], head["acc_corr"], words[8 + 3]) == (6, 1, prm.count_max), head
    assert [(kind, bin_index) for _, kind, _, bin_index in bench.reports] == [("corrected", 3)]
