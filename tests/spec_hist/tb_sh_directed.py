"""spec_hist directed tests against the model, every output compared in every cycle and every
readout compared with the plain tally: random initial state, the clear after reset from random
RAM contents, the same bin on every cycle, a bin repeating at every distance, all bins once,
the bin mapping at its limits, saturation, period_end with events in flight, the held swap and
its late flag, the readout with and without back-pressure (its time measured, and fixed stall
patterns against the issue rule's claim), reset in every state, the pipeline depth as the pins
show it."""

import random

import cocotb

from model import hsiao
from spec_hist import sh_stim
from spec_hist.sh_bench import RO_TMR, Bench, params
from spec_hist.sh_model import (ACCUM, ACC_DEPTH, CLEAR, DRAIN, DRAIN_CYCLES, FWD_DEPTH,
                                HDR_WORDS, INIT, READOUT, RO_FIFO_DEPTH, RO_LATENCY,
                                STATE_NAMES, header_fields)


@cocotb.test()
async def random_initial_state(dut):
    """First test of the simulation: flops and both RAMs start random; reset gives every
    output its reset value, in_ready stays low for NUM_BINS + 1 cycles while both banks are
    written with zero, then events count from zero."""
    bench = Bench(dut, seed=1)
    await bench.start()
    prm = bench.params
    start = bench.cycle
    low = 0
    await bench.one_cycle()
    while not bench.prev_outputs["in_ready"]:
        low += 1
        await bench.one_cycle()
    assert low == prm.num_bins + 1, f"in_ready low for {low} cycles after reset"
    assert all(word == 0 for sram in bench.srams for word in sram.words)
    bench.feed(sh_stim.uniform_bins(bench.rng, prm.num_bins, 3 * prm.num_bins), gap_prob=0.2)
    await bench.drain()
    assert bench.readout_checks == 1
    bench.log("in_ready low for %d cycles from reset (NUM_BINS + 1 = %d), cycle %d on",
              low, prm.num_bins + 1, start)


@cocotb.test()
async def clear_from_random_ram(dut):
    """Reset with both banks full of random words (power-up): the clear writes bin k of both
    banks in cycle k + 1, and the first period reads only zeros where no event went."""
    bench = Bench(dut, seed=2)
    bench.write_pin_log = True
    await bench.start()
    prm = bench.params
    release = bench.cycle
    await bench.until_accum()
    clears = [(cycle - release, bank, addr, data) for cycle, bank, addr, data in
              bench.write_pins]
    expected = [(k + 1, bank, k, 0) for k in range(prm.num_bins) for bank in (0, 1)]
    assert clears == expected, f"clear writes {clears[:6]} ..."
    bench.feed([1, 2, 2])
    await bench.drain()
    words = [word for _, word, _, _ in bench.readouts[-1]]
    assert words[HDR_WORDS:] == [0, 1, 2] + [0] * (prm.num_bins - 3)


@cocotb.test()
async def pipeline_depth_on_the_pins(dut):
    """Isolated events: the read of an event accepted in cycle t on the pins in t+1, its write
    in t+ACC_DEPTH; the count visible to a read from t+ACC_DEPTH+1 on."""
    bench = Bench(dut, seed=3)
    bench.write_pin_log = True
    await bench.start()
    await bench.until_accum()
    prm = bench.params
    latencies = []
    for bin_index in (0, 1, prm.num_bins - 1, prm.num_bins // 2):
        bench.feed([bin_index])
        await bench.run(1)
        accepted = bench.accepted[-1][0]
        bench.write_pins.clear()
        await bench.run(ACC_DEPTH + 2)
        writes = [(cycle - accepted, addr) for cycle, bank, addr, _ in bench.write_pins]
        assert writes == [(ACC_DEPTH, bin_index)], f"writes {writes}"
        latencies.append(writes[0][0])
    bench.log("acceptance to write pins: %s cycles (ACC_DEPTH = %d)", latencies, ACC_DEPTH)
    await bench.drain()


@cocotb.test()
async def same_bin_every_cycle(dut):
    """The same bin on every cycle for thousands of cycles, in both banks: one count per event,
    one write per cycle, in_ready never low."""
    bench = Bench(dut, seed=4)
    await bench.start()
    await bench.until_accum()
    prm = bench.params
    for hot in (5, prm.num_bins - 1):
        first = len(bench.accepted)
        bench.feed(sh_stim.same_bin(hot, 4000))
        await bench.run(4010)
        assert bench.stall_cycles == 0 and len(bench.accepted) == first + 4000
        bench.log("bin %d 4000 times: %.3f events accepted per cycle", hot,
                  bench.throughput(first))
        assert bench.throughput(first) == 1.0
        await bench.drain()
    assert bench.readout_checks == 2


@cocotb.test()
async def bin_repeating_at_every_distance(dut):
    """A bin repeating at every distance from 1 to ACC_DEPTH + 2 (forward from W, H1, H2, then
    the RAM), other bins between, at full rate; then random bins at small distances."""
    bench = Bench(dut, seed=5)
    await bench.start()
    await bench.until_accum()
    prm = bench.params
    bench.feed(sh_stim.every_distance(bench.rng, prm.num_bins, 3, ACC_DEPTH + 2, 40))
    await bench.drain()
    assert bench.throughput() == 1.0
    first = len(bench.accepted)
    bench.feed(sh_stim.pairs_at_distance(bench.rng, prm.num_bins, ACC_DEPTH + 2, 3000))
    await bench.drain()
    assert bench.readout_checks == 2 and bench.throughput(first) == 1.0


@cocotb.test()
async def all_bins_once(dut):
    """Every bin once in order, then every bin once in reverse in the other bank."""
    bench = Bench(dut, seed=6)
    await bench.start()
    await bench.until_accum()
    prm = bench.params
    bench.feed(sh_stim.all_bins(prm.num_bins))
    await bench.drain()
    bench.feed(sh_stim.all_bins(prm.num_bins, list(reversed(range(prm.num_bins)))))
    await bench.drain()
    for readout in bench.readouts[-2:]:
        assert [word for _, word, _, _ in readout[HDR_WORDS:]] == [1] * prm.num_bins


@cocotb.test()
async def mapping_at_limits(dut):
    """bin_offset and bin_shift at their limits, changed between periods: offset 0, 1 and the
    largest, shift 0, the largest that still spreads values and the largest the port holds
    (all in bin 0); underflow and overflow beside the first and last bins."""
    prm = params()
    value_max = (1 << prm.value_w) - 1
    shift_max = (1 << prm.shift_w) - 1
    rng = random.Random(7)
    cases = [(0, 0), (1, 0), (value_max, 0), (value_max // 3, 2), (0, prm.value_w - 1),
             (5, shift_max), (0, shift_max), (max(0, value_max - prm.num_bins), 0)]
    bench = Bench(dut, seed=70)
    await bench.start()
    await bench.until_accum()
    for offset, shift in cases:
        mapping = sh_stim.Mapping(prm.value_w, prm.num_bins, offset, shift)
        bench.mapping = mapping
        reach = mapping.bins_reachable()
        targets = [0, reach - 1] + [rng.randrange(reach) for _ in range(50)]
        if offset > 0:
            targets += ["under"] * 5
        if offset + (prm.num_bins << shift) <= value_max:
            targets += ["over"] * 5
        rng.shuffle(targets)
        checks = bench.readout_checks
        accepted = len(bench.accepted)
        bench.feed(targets, gap_prob=0.1)
        await bench.drain()
        assert bench.readout_checks == checks + 1, f"offset {offset} shift {shift}"
        # The plain classification of every accepted value, independent of the model.
        kinds = [mapping.classify(value)[0] for _, value in bench.accepted[accepted:]]
        head = header_fields([word for _, word, _, _ in bench.readouts[-1]])
        assert (head["underflow"], head["overflow"], head["events"]) == \
            (kinds.count("under"), kinds.count("over"), len(targets)), \
            f"offset {offset} shift {shift}: header {head}"


@cocotb.test()
async def saturation(dut):
    """A bin driven past its maximum (a short counter build, or a full 24-bit counter loaded
    through its RAM word): it stays at the maximum and each further event counts as
    saturated."""
    bench = Bench(dut, seed=8)
    await bench.start()
    await bench.until_accum()
    prm = bench.params
    if prm.count_max < 100000:
        bench.feed(sh_stim.same_bin(2, prm.count_max + 300))
        await bench.drain(end_period=False)
        bench.feed(sh_stim.repeat_at_distance(bench.rng, prm.num_bins, 2, 3, 200))
    else:
        # Preload bin 2 of the accumulating bank near the maximum through its RAM word, in the
        # model and the SRAM alike (a count the RAM could hold).
        start = prm.count_max - 40
        word = hsiao.encode(start, prm.bin_count_w)
        bank = bench.model.acc_bank
        bench.srams[bank].words[2] = word
        bench.model.banks[bank][2] = word
        # The tally does not know the preloaded count: the header is checked here instead.
        bench.tally_check = False
        bench.feed(sh_stim.same_bin(2, 100))
    await bench.drain()
    words = [word for _, word, _, _ in bench.readouts[-1]]
    head = header_fields(words)
    assert words[HDR_WORDS + 2] == prm.count_max and head["saturated"] > 0
    if not bench.tally_check:
        assert (head["events"], head["saturated"]) == (100, 60), f"header {head}"
    bench.log("bin 2 saturated at %d, %d saturated events", prm.count_max, head["saturated"])


@cocotb.test()
async def period_end_with_events_in_flight(dut):
    """period_end while events stream at full rate, on the same bin and at every distance:
    events of the swap cycle count in the old bank, later ones in the new one; nothing lost
    across the boundary."""
    bench = Bench(dut, seed=9)
    await bench.start()
    await bench.until_accum()
    prm = bench.params
    for offset in range(ACC_DEPTH + 2):
        bench.feed(sh_stim.pairs_at_distance(bench.rng, min(prm.num_bins, 4), 3, 400))
        await bench.run(50 + offset)
        bench.period_end_at.add(bench.cycle)
        await bench.until_accum()
    await bench.drain()
    assert bench.readout_checks == ACC_DEPTH + 3


@cocotb.test()
async def held_swap_and_late_flag(dut):
    """period_end in INIT, CLEAR, DRAIN, READOUT (first, middle and last cycle): held, shown on
    swap_pending, the swap at the end of the first ACCUM cycle, late in that period's header;
    strobes while pending absorbed."""
    bench = Bench(dut, seed=10)
    await bench.start()
    prm = bench.params
    bench.period_end_at.add(bench.cycle)              # INIT (cycle 0)
    bench.period_end_at.add(bench.cycle + 5)          # CLEAR: absorbed
    bench.feed(sh_stim.uniform_bins(bench.rng, prm.num_bins, 100000), gap_prob=0.3)
    await bench.until_accum()
    await bench.until_state(DRAIN)
    bench.period_end_at.add(bench.cycle + 1)          # DRAIN
    await bench.until_accum()
    await bench.until_state(READOUT)
    bench.period_end_at.add(bench.cycle)              # first READOUT cycle
    await bench.until_accum()
    await bench.until_state(READOUT)
    bench.period_end_at.add(bench.cycle + prm.readout_words // 2)    # middle
    await bench.until_accum()
    await bench.until_state(READOUT)

    def last_readout_cycle(bench):
        out = bench.prev_outputs
        return int(bench.model.state == READOUT and out is not None and out["out_valid"] and
                   bench.model.fifo_count() == 1 and bench.model.ro_issue >= prm.readout_words
                   and bench.model.ro_r is None and bench.model.ro_x is None
                   and bench.model.ro_y is None)

    bench.period_end_fn = last_readout_cycle          # the last READOUT cycle
    await bench.until_accum()
    bench.period_end_fn = None
    await bench.run(1)
    await bench.drain(finish_source=False)
    lates = [header_fields([w for _, w, _, _ in readout])["late"]
             for readout in bench.readouts]
    bench.log("late flags of the readouts: %s", lates)
    assert lates[:5] == [1, 1, 1, 1, 1]


async def readout_run(dut, seed, ready_prob):
    bench = Bench(dut, seed=seed)
    await bench.start()
    await bench.until_accum()
    prm = bench.params
    bench.consumer.ready_prob = ready_prob
    bench.feed(sh_stim.uniform_bins(bench.rng, prm.num_bins, 2 * prm.num_bins))
    await bench.run(2 * prm.num_bins + 10)
    swap = bench.cycle
    bench.period_end_at.add(swap)
    first_valid = len(bench.valid_cycles)
    await bench.run(1)
    await bench.until_accum()
    valid = bench.valid_cycles[first_valid:]
    taken = [cycle for cycle, _, _, _ in bench.taken if cycle >= swap]
    stalls = len(valid) - len(taken)
    duration = taken[-1] - valid[0] + 1
    assert valid[0] == swap + DRAIN_CYCLES + 1 + RO_LATENCY, \
        f"first out_valid {valid[0] - swap} cycles after the swap cycle"
    assert valid == list(range(valid[0], valid[-1] + 1)), "out_valid fell inside the readout"
    assert duration == prm.readout_words + stalls, \
        f"readout of {duration} cycles with {stalls} stalls"
    assert bench.cycle == swap + prm.swap_to_accum(stalls)
    return bench, duration, stalls


@cocotb.test()
async def readout_without_back_pressure(dut):
    bench, duration, stalls = await readout_run(dut, 11, 1.0)
    assert stalls == 0 and duration == bench.params.readout_words
    bench.log("readout of %d words without back-pressure: %d cycles (%.2f us at 50 MHz), "
              "first word %d cycles after the swap cycle", bench.params.readout_words,
              duration, duration * 0.02, DRAIN_CYCLES + 1 + RO_LATENCY)


@cocotb.test()
async def readout_with_random_back_pressure(dut):
    for ready_prob in (0.5, 0.1, 0.9):
        bench, duration, stalls = await readout_run(dut, 12, ready_prob)
        bench.log("readout with out_ready at %.0f %%: %d cycles, %d stalls (words + stalls = "
                  "%d)", 100 * ready_prob, duration, stalls,
                  bench.params.readout_words + stalls)


@cocotb.test()
async def reset_in_every_state(dut):
    """Reset in INIT, CLEAR, ACCUM (events in flight), DRAIN, READOUT (first cycle, stalled,
    last word offered), each followed by a full period checked against the tally."""
    bench = Bench(dut, seed=13)
    await bench.start()
    prm = bench.params
    plans = [(INIT, 0), (CLEAR, 0), (CLEAR, prm.num_bins // 2), (CLEAR, prm.num_bins - 1),
             (ACCUM, 37), (DRAIN, 2), (READOUT, 0), (READOUT, prm.readout_words // 2),
             (READOUT, -1)]
    for state, delay in plans:
        bench.consumer.ready_prob = 0.6
        bench.feed(sh_stim.uniform_bins(bench.rng, prm.num_bins, 100000), gap_prob=0.1)
        if state in (INIT, CLEAR):
            await bench.reset(1)
        if state in (DRAIN, READOUT):
            await bench.until_accum()
            await bench.run(20)
            bench.period_end_at.add(bench.cycle)
            await bench.run(1)
        await bench.until_state(state)
        if delay == -1:
            # The last word offered and held by back-pressure.
            while not (bench.model.fifo_count() >= 1 and bench.model.ro_issue >=
                       prm.readout_words and bench.model.ro_x is None and
                       bench.model.ro_y is None):
                await bench.one_cycle()
            bench.consumer.ready_prob = 0.0
            await bench.run(3)
        else:
            await bench.run(delay)
        bench.log("reset in %s, %d cycles in (cycle %d)", STATE_NAMES[state], delay,
                  bench.cycle)
        await bench.reset(bench.rng.randrange(1, 4))
        bench.consumer.ready_prob = 0.6
        await bench.drain(finish_source=False)
    assert bench.readout_checks >= len(plans)


@cocotb.test()
async def forwarding_distances_across_swap(dut):
    """The same bin in both banks across a swap, every distance: the banks never share a
    word."""
    bench = Bench(dut, seed=14)
    await bench.start()
    await bench.until_accum()
    for distance in range(1, FWD_DEPTH + 3):
        bench.feed(sh_stim.repeat_at_distance(bench.rng, bench.params.num_bins, 6, distance,
                                              30))
        await bench.run(distance * 10)
        bench.period_end_at.add(bench.cycle)
        await bench.until_accum()
    await bench.drain()
    assert bench.readout_checks == FWD_DEPTH + 3


# out_ready patterns of one readout, as functions of the cycle offset from the first out_valid
# (the readout bank's words: 0 .. HDR_WORDS - 1 the header, then the bins); 1 is ready.
def _bursts(offset):
    """Stalls of 1 to 6 cycles, each after 1 to 3 ready cycles."""
    period = 0
    for length in range(1, 7):
        for gap in range(1, 4):
            if offset < period + gap:
                return 1
            if offset < period + gap + length:
                return 0
            period += gap + length
    return 1


BACK_PRESSURE_PATTERNS = {
    "none": lambda offset, words: 1,
    "first_word": lambda offset, words: int(offset != 0),
    "first_bin": lambda offset, words: int(offset != HDR_WORDS),
    "last_word": lambda offset, words: int(offset not in (words - 1, words)),
    "every_other": lambda offset, words: offset % 2,
    "one_in_three": lambda offset, words: int(offset % 3 != 1),
    "bursts": lambda offset, words: _bursts(offset),
    "long_in_header": lambda offset, words: int(not 2 <= offset < 14),
    "long_in_bins": lambda offset, words: int(not HDR_WORDS + 3 <= offset < HDR_WORDS + 23),
}


@cocotb.test()
async def readout_back_pressure_patterns(dut):
    """The issue rule's claim at RO_LATENCY 4: fixed out_ready patterns (single stalls on the
    first word, the first bin and the last word, every other cycle, bursts of 1 to 6, long
    stalls that fill the FIFO in the header and in the bins), each on one readout. Measured on
    the pins: the first out_valid in n+9; out_valid never falls inside the readout; words plus
    one cycle per stall; the readout bank's bins read in order, one per cycle without
    back-pressure (bin k in n+14+k), each zero write one cycle after its read, each word
    offered no earlier than three cycles after its read (exactly three without
    back-pressure); words issued and not taken never more than RO_FIFO_DEPTH."""
    bench = Bench(dut, seed=15)
    await bench.start()
    await bench.until_accum()
    prm = bench.params
    words = prm.readout_words
    for name, pattern in BACK_PRESSURE_PATTERNS.items():
        bench.feed(sh_stim.uniform_bins(bench.rng, prm.num_bins, prm.num_bins))
        await bench.drain(end_period=False)
        ro_bank = bench.model.acc_bank
        swap = bench.cycle
        first = swap + DRAIN_CYCLES + 1 + RO_LATENCY
        assert first == swap + 9
        bench.consumer.pattern = lambda cycle: pattern(cycle - first, words) \
            if cycle >= first else 1
        bench.period_end_at.add(swap)
        pins = []                       # (cycle, outputs, out_ready) of every readout cycle
        await bench.run(1)
        while bench.model.state != ACCUM:
            cycle = bench.cycle
            await bench.one_cycle()
            pins.append((cycle, bench.prev_outputs, bench.consumer.pattern(cycle)))
        bench.consumer.pattern = None
        valid = [cycle for cycle, out, _ in pins if out["out_valid"]]
        stalls = sum(1 for _, out, ready in pins if out["out_valid"] and not ready)
        taken = [cycle for cycle, out, ready in pins if out["out_valid"] and ready]
        assert valid[0] == first, f"{name}: first out_valid {valid[0] - swap} after the swap"
        assert valid == list(range(first, taken[-1] + 1)), f"{name}: out_valid fell"
        assert len(taken) == words and taken[-1] - first + 1 == words + stalls, \
            f"{name}: {taken[-1] - first + 1} cycles, {words} words, {stalls} stalls"
        assert bench.cycle == swap + prm.swap_to_accum(stalls), name
        reads = [(cycle, out[f"mem{ro_bank}_rd_addr"]) for cycle, out, _ in pins
                 if out[f"mem{ro_bank}_rd_en"]]
        clears = [(cycle, out[f"mem{ro_bank}_wr_addr"]) for cycle, out, _ in pins
                  if out[f"mem{ro_bank}_wr_en"]]
        assert [addr for _, addr in reads] == list(range(prm.num_bins)), name
        assert clears == [(cycle + 1, addr) for cycle, addr in reads], name
        assert all(out[f"mem{ro_bank}_wr_data"] == 0 for _, out, _ in pins
                   if out[f"mem{ro_bank}_wr_en"])
        offered = {}                    # word index -> first cycle offered
        for cycle, out, ready in pins:
            if out["out_valid"]:
                offered.setdefault(len([t for t in taken if t < cycle]), cycle)
        for cycle, addr in reads:
            delay = offered[HDR_WORDS + addr] - cycle
            taken_before = sum(1 for t in taken if t < cycle)
            assert delay >= 3, f"{name}: bin {addr} read in {cycle}, offered {delay} later"
            assert HDR_WORDS + addr + 1 - taken_before <= RO_FIFO_DEPTH, \
                f"{name}: bin {addr} issued with {taken_before} words taken"
        if name == "none":
            assert reads == [(swap + 14 + k, k) for k in range(prm.num_bins)]
            assert all(offered[HDR_WORDS + addr] - cycle == 3 for cycle, addr in reads)
        bench.log("back-pressure %s: %d stalls, %d cycles from the first out_valid to the "
                  "last word (words + stalls = %d)", name, stalls, taken[-1] - first + 1,
                  words + stalls)
    assert bench.readout_checks == len(BACK_PRESSURE_PATTERNS)


@cocotb.test()
async def readout_control_fields(dut):
    """The readout control register holds ro_state_t's fields in the specification's order,
    first field in the top bits, in every replica: read in every cycle of two readouts (one
    with back-pressure) and of the ACCUM cycles around them, each field against the model's
    readout state (the issue index; each stage's valid bit, and its index while valid; the
    FIFO's count as write minus read pointer)."""
    bench = Bench(dut, seed=16)
    await bench.start()
    await bench.until_accum()
    prm = bench.params
    fields = prm.ro_fields()
    register = bench.handle(RO_TMR)
    replicas = 3 if prm.tmr_ctrl else 1
    assert len(register) == replicas * prm.ro_bits(), \
        f"{len(register)} bits in {RO_TMR}, {replicas} x {prm.ro_bits()} expected"
    model = bench.model
    checked = 0
    for ready_prob in (1.0, 0.5):
        bench.consumer.ready_prob = ready_prob
        bench.feed(sh_stim.uniform_bins(bench.rng, prm.num_bins, prm.num_bins))
        await bench.drain(end_period=False)
        bench.period_end_at.add(bench.cycle)
        seen_readout, accum_after = False, 0
        while accum_after < 3:
            # The model's state of the coming cycle, the register's value in it.
            expected = {"issue_idx": model.ro_issue, "rd_valid": int(model.ro_r is not None),
                        "cap_valid": int(model.ro_x is not None),
                        "dec_valid": int(model.ro_y is not None)}
            for name, stage in (("rd_idx", model.ro_r), ("cap_idx", model.ro_x),
                                ("dec_idx", model.ro_y)):
                if stage is not None:
                    expected[name] = stage.idx
            count = model.fifo_count()
            await bench.one_cycle()
            value = int(register.value)
            for replica in range(replicas):
                word = value >> (replica * prm.ro_bits())
                got = {name: (word >> pos) & ((1 << width) - 1)
                       for name, (pos, width) in fields.items()}
                for name, want in expected.items():
                    assert got[name] == want, \
                        f"cycle {bench.cycle - 1}: replica {replica} {name} {got[name]}, " \
                        f"model {want}"
                fifo = (got["fifo_wr"] - got["fifo_rd"]) % (1 << fields["fifo_wr"][1])
                assert fifo == count, f"cycle {bench.cycle - 1}: FIFO count {fifo}, model {count}"
            checked += 1
            seen_readout |= model.state == READOUT
            accum_after += int(seen_readout and model.state == ACCUM)
            assert checked < 4 * prm.readout_words + 100, "the readouts did not finish"
    assert checked > 2 * prm.readout_words and bench.readout_checks == 2
    bench.log("readout control fields checked in %d cycles", checked)
