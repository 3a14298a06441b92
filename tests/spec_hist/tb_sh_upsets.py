"""spec_hist upsets against the model, every output compared in every cycle: single and double
bit errors in the bin RAMs at random bins and moments (the accumulating bank, a bin in flight,
the bank being read out), every correction, restart and report predicted; single-replica upsets
in every bit of both TMR registers at random moments in every state (no output changes but
tmr_err in the next cycle); upsets of the read data registers (stage C's raw word, the
readout's Y raw word), which the decoder after each corrects."""

import random

import cocotb

from spec_hist import sh_stim
from spec_hist.sh_bench import C_RAW, CTRL_TMR, RO_RAW, RO_TMR, Bench, params, tmr_registers
from spec_hist.sh_model import ACCUM, CLEAR, DRAIN, HDR_WORDS, READOUT, header_fields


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


async def until_in_c(bench, bin_index, forwards, limit=40):
    """Cycles on until the token of bin_index is in stage C, taking its base from the RAM
    (forwards False) or from a write in flight (forwards True)."""
    for _ in range(limit):
        stage = bench.model.c_stage
        if stage is not None and stage.bin == bin_index and \
                (stage.select is not None) == forwards:
            return stage.bank
        await bench.one_cycle()
    raise AssertionError(f"cycle {bench.cycle}: bin {bin_index} not in stage C")


def plant_c_raw(bench, mask):
    bench.register_upset_at(bench.cycle, C_RAW, mask, lambda model: model.upset_c_raw(mask))


@cocotb.test()
async def c_raw_word_upsets(dut):
    """An upset of stage C's raw word (the read data register): for every bit, a single error
    that C's decoder corrects, reported in the next cycle with its bank and bin, counted in
    header word 6, the count right (the readout equals the plain tally); a token that forwards
    ignores it; on a RAM word that already holds a single error it makes a double error, and
    the bin restarts at one."""
    bench = Bench(dut, 510)
    prm = bench.params
    rng = random.Random(510)
    await bench.start()
    await bench.until_accum()
    # Every bit, each on an isolated event that reads its bin from the RAM.
    bins = [rng.randrange(prm.num_bins) for _ in range(prm.code_w)]
    for bit, bin_index in enumerate(bins):
        bench.feed([bin_index])
        bank = await until_in_c(bench, bin_index, forwards=False)
        plant_c_raw(bench, 1 << bit)
        stage_c = bench.cycle
        await bench.run(6)
        assert bench.reports[-1] == (stage_c + 1, "corrected", bank, bin_index), \
            f"bit {bit}: reports {bench.reports[-2:]}"
    assert len(bench.reports) == prm.code_w
    await bench.drain()
    head = header_fields([word for _, word, _, _ in bench.readouts[-1]])
    assert (head["acc_corr"], head["acc_uncorr"]) == (prm.code_w, 0), head
    assert bench.readout_checks == 1
    # Tokens that forward: from W, H1 and H2 (the same bin at distance 1, 2 and 3).
    for distance in (1, 2, 3):
        others = rng.sample([b for b in range(prm.num_bins) if b != 5], distance - 1)
        bench.feed([5] + others + [5])
        await until_in_c(bench, 5, forwards=False)
        await bench.one_cycle()
        await until_in_c(bench, 5, forwards=True)
        plant_c_raw(bench, 1 << rng.randrange(prm.code_w))
        await bench.run(8)
    await bench.drain()
    assert len(bench.reports) == prm.code_w and bench.readout_checks == 2
    # A single error already in the RAM word: the planted bit makes a double error.
    bench.tally_check = False
    for bit in rng.sample(range(prm.code_w), 4):
        bench.feed([7, 7, 7])
        await bench.run(10)
        other = rng.choice([b for b in range(prm.code_w) if b != bit])
        bench.flip_at(bench.cycle, bench.model.acc_bank, 7, [other])
        bench.feed([7])
        bank = await until_in_c(bench, 7, forwards=False)
        plant_c_raw(bench, 1 << bit)
        stage_c = bench.cycle
        await bench.run(6)
        assert bench.reports[-1] == (stage_c + 1, "uncorrectable", bank, 7), \
            f"bits {bit} and {other}: reports {bench.reports[-2:]}"
    await bench.drain()
    words = [word for _, word, _, _ in bench.readouts[-1]]
    head = header_fields(words)
    assert (head["acc_corr"], head["acc_uncorr"], words[8 + 7]) == (0, 4, 1), head
    assert bench.register_upsets_done == prm.code_w + 3 + 4
    bench.log("%d upsets of stage C's raw word: %d reports", bench.register_upsets_done,
              len(bench.reports))


async def readout_with_ro_raw_upsets(bench, plants):
    """Ends the period and streams its readout, flipping plants[bin] in the Y raw word while
    that bin's word is in Y; returns the bins planted."""
    bench.period_end_at.add(bench.cycle)
    await bench.run(1)
    await bench.until_state(READOUT)
    done = []
    while bench.model.state == READOUT:
        stage = bench.model.ro_y
        if stage is not None and stage.idx - HDR_WORDS in plants:
            mask = plants[stage.idx - HDR_WORDS]
            bench.register_upset_at(bench.cycle, RO_RAW, mask,
                                    lambda model, mask=mask: model.upset_ro_raw(mask))
            done.append(stage.idx - HDR_WORDS)
        await bench.one_cycle()
    return done


@cocotb.test()
async def ro_raw_word_upsets(dut):
    """An upset of the readout's Y raw word (the read data register) while its bin word is in
    Y, with back-pressure: a single error that Y's decoder corrects, the word right (the
    readout equals the plain tally) and the error counted in the next header's word 7; on a
    RAM word that already holds a single error, the word flagged uncorrectable and counted
    so."""
    bench = Bench(dut, 511)
    prm = bench.params
    rng = random.Random(511)
    await bench.start()
    await bench.until_accum()
    bench.consumer.ready_prob = 0.6
    bench.feed(sh_stim.uniform_bins(rng, prm.num_bins, 3 * prm.num_bins))
    await bench.drain(end_period=False)
    targets = sorted({0, prm.num_bins - 1} | set(rng.sample(range(prm.num_bins), 6)))
    plants = {bin_index: 1 << rng.randrange(prm.code_w) for bin_index in targets}
    done = await readout_with_ro_raw_upsets(bench, plants)
    assert done == targets and not any(flag for _, _, flag, _ in bench.readouts[-1])
    assert bench.readout_checks == 1
    # The next period: its header carries those errors; one bin with a single RAM error and
    # another bit planted comes out flagged.
    bench.feed(sh_stim.uniform_bins(rng, prm.num_bins, 2 * prm.num_bins))
    await bench.drain(end_period=False)
    target = rng.randrange(prm.num_bins)
    bit, other = rng.sample(range(prm.code_w), 2)
    bench.flip_at(bench.cycle, bench.model.acc_bank, target, [other])
    await bench.run(1)
    bench.tally_check = False
    done = await readout_with_ro_raw_upsets(bench, {target: 1 << bit})
    assert done == [target]
    readout = bench.readouts[-1]
    head = header_fields([word for _, word, _, _ in readout])
    assert (head["ro_corr"], head["ro_uncorr"]) == (len(targets), 0), head
    assert [index - HDR_WORDS for index, (_, _, flag, _) in enumerate(readout) if flag] == \
        [target]
    bench.tally_check = True
    bench.feed(sh_stim.uniform_bins(rng, prm.num_bins, 100))
    await bench.drain()
    head = header_fields([word for _, word, _, _ in bench.readouts[-1]])
    assert (head["ro_corr"], head["ro_uncorr"]) == (0, 1), head
    bench.log("%d upsets of the readout's Y raw word", bench.register_upsets_done)
