"""Corrected-bit index, syndrome and error counters of nibble_scrub at the top level: corr_bit for
every codeword bit from client and scrub reads, uncorr_syndrome for every double error and for
wider patterns, counter clears with and without an event in the clearing cycle, saturation, and
upset_count against the upsets injected."""

import cocotb

from model import hsiao
from model.top_model import READ_LAT
from top.tb_top_bench import Bench

PHASE_READ = 1
TMR_REGISTERS = (
    "u_sched.u_frame_tmr", "u_sched.u_sweep_tmr", "u_sched.u_init_tmr", "u_mem_port.u_cmd_tmr",
    "u_mem_port.u_addr_tmr", "u_mem_port.u_token_tmr", "u_ecc_pipe.u_token_d_tmr",
    "u_ecc_pipe.u_token_c_tmr", "u_ecc_pipe.u_token_s_tmr", "u_wr_port.u_snoop_tmr",
    "u_scrub_ctrl.u_queue_tmr",
)


def outputs_at(bench, bench_cycle):
    for cyc, _, got in bench.log:
        if cyc == bench_cycle:
            return got
    raise AssertionError(f"bench cycle {bench_cycle} not in the log")


def grant_cycle(bench, addr, since):
    for bench_cycle, _, request in bench.rd.grants:
        if request["addr"] == addr and bench_cycle >= since:
            return bench_cycle
    raise AssertionError(f"no read grant of {addr:#x}")


def columns_xor(data_w, bits):
    syndrome = 0
    for bit in bits:
        syndrome ^= hsiao.columns(data_w)[bit]
    return syndrome


async def read_patterns(bench, patterns, base):
    """Flip each pattern (a list of bits) into its own word from base upwards, read every word
    through the client port; return [(address, bits, outputs in the response cycle)]."""
    since = bench.bench_cycle
    cases = []
    for index, bits in enumerate(patterns):
        addr = base + index
        bench.sram.flip_now(addr, bits)
        bench.rd.push(addr=addr)
        cases.append((addr, bits))
    await bench.run_until(lambda: not bench.rd.busy(), 2 * bench.frame_len * len(patterns) + 100)
    await bench.drain()
    return [(addr, bits, outputs_at(bench, grant_cycle(bench, addr, since) + READ_LAT))
            for addr, bits in cases]


async def corr_bit_every_position(dut, seed):
    bench = Bench(dut, seed=seed)
    await bench.start()
    code_w, depth, frame_len = bench.code_w, bench.depth, bench.frame_len
    # Client reads of words the sweep does not reach during the test.
    for addr, bits, got in await read_patterns(bench, [[bit] for bit in range(code_w)],
                                               depth - 2 * code_w):
        assert got["rd_corrected"] and got["corr_pulse"] and not got["err_from_scrub"], \
            f"bit {bits[0]}: {got}"
        assert (got["corr_addr"], got["corr_bit"]) == (addr, bits[0]), \
            f"bit {bits[0]}: corr_addr {got['corr_addr']:#x} corr_bit {got['corr_bit']}"
    # Scrub reads: words just ahead of the sweep pointer, which reads address f in frame f.
    frame = bench.spec_cycle // frame_len + 8
    targets = {(frame + bit) % depth: bit for bit in range(code_w)}
    for addr, bit in targets.items():
        bench.sram.flip_now(addr, [bit])
    end = (frame + code_w + 4) * frame_len
    await bench.run(end - bench.spec_cycle)
    seen = {}
    for cyc, spec, got in bench.log:
        if spec is not None and got["corr_pulse"] and got["err_from_scrub"]:
            seen[got["corr_addr"]] = got["corr_bit"]
    assert {addr: seen.get(addr) for addr in targets} == targets, \
        f"scrub corr_bit {[(hex(a), seen.get(a), b) for a, b in targets.items() if seen.get(a) != b]}"
    assert all(bench.sram.words[addr] == hsiao.encode(bench.sram.words[addr] & ((1 << bench.data_w)
                                                                                 - 1), bench.data_w)
               for addr in targets), "a scrubbed word was not written back corrected"
    await bench.drain()
    bench.finish(f"corr_bit for bits 0..{code_w - 1}")


@cocotb.test()
async def test_corr_bit_every_position(dut):
    """A single-bit error in every codeword bit, 0 to CODE_W-1, found by a client read and by
    the sweep: corr_bit names the bit, loaded with corr_addr and held until the next pulse."""
    await corr_bit_every_position(dut, seed=401)


@cocotb.test()
async def test_uncorr_syndrome(dut):
    """Every double error (all pairs of codeword bits) and random wider patterns, read through
    the client port: uncorr_syndrome is the XOR of the flipped bits' columns of H, loaded with
    uncorr_addr; a pattern whose syndrome is a column reads as corrected with that corr_bit."""
    bench = Bench(dut, seed=411)
    await bench.start()
    code_w, data_w, depth = bench.code_w, bench.data_w, bench.depth
    pairs = [[first, second] for first in range(code_w) for second in range(first + 1, code_w)]
    wider = [sorted(bench.rng.sample(range(code_w), width)) for width in (3, 4, 5) * 20]
    columns = hsiao.columns(data_w)
    kinds = {"double": 0, "wide_uncorrectable": 0, "wide_miscorrected": 0}
    results = await read_patterns(bench, pairs + wider, depth - len(pairs) - len(wider))
    for addr, bits, got in results:
        syndrome = columns_xor(data_w, bits)
        if syndrome == 0:
            # A weight-4 pattern that is itself a codeword: the word reads clean.
            assert not (got["rd_corrected"] or got["rd_uncorrectable"]), f"bits {bits}: {got}"
            kinds["wide_clean"] = kinds.get("wide_clean", 0) + 1
        elif len(bits) == 2 or syndrome not in columns:
            assert got["rd_uncorrectable"] and got["uncorr_pulse"], f"bits {bits}: {got}"
            assert (got["uncorr_addr"], got["uncorr_syndrome"]) == (addr, syndrome), \
                f"bits {bits}: uncorr_addr {got['uncorr_addr']:#x} " \
                f"uncorr_syndrome {got['uncorr_syndrome']:#x}, expected {syndrome:#x}"
            kinds["double" if len(bits) == 2 else "wide_uncorrectable"] += 1
        else:
            assert got["rd_corrected"] and got["corr_bit"] == columns.index(syndrome), \
                f"bits {bits}: {got}"
            kinds["wide_miscorrected"] += 1
    dut._log.info("syndrome reports: %s", kinds)
    assert kinds["double"] == code_w * (code_w - 1) // 2 and kinds["wide_uncorrectable"] > 10
    bench.finish("uncorr_syndrome")


def counts(got):
    return got["corr_count"], got["uncorr_count"], got["upset_count"]


@cocotb.test()
async def test_counter_clear(dut):
    """count_clr in a cycle with no event in its edge clears all three counters to 0; in the
    cycle whose edge loads a corr, uncorr or tmr_err pulse it leaves that counter at 1; held
    over several events it leaves only the last; between clears the counters never decrease
    and equal the pulses (and the upsets injected) since the last clear."""
    bench = Bench(dut, seed=421)
    await bench.start()
    frame_len, depth, code_w = bench.frame_len, bench.depth, bench.code_w
    tmr = bench.tmr
    clears = []

    def clear_at(spec, cycles=1):
        for offset in range(cycles):
            clears.append(spec + offset)
        bench.at(bench.spec_to_bench(spec), lambda hooked: setattr(hooked, "count_clr", 1))
        bench.at(bench.spec_to_bench(spec + cycles),
                 lambda hooked: setattr(hooked, "count_clr", 0))

    # Some events first, so that each clear has something to clear.
    base = depth - 40
    for index in range(6):
        bench.sram.flip_now(base + index, [index] if index % 2 else [index, index + 7])
        bench.rd.push(addr=base + index)
    await bench.drain()
    got = bench.log[-1][2]
    assert got["corr_count"] >= 3 and got["uncorr_count"] >= 3, counts(got)
    frame = bench.spec_cycle // frame_len + 4
    read_slot = frame * frame_len + PHASE_READ
    # 1. A clear with no event at its edge.
    clear_at(read_slot)
    # 2. A clear in the cycle before a corrected read's response, and 3. before an
    # uncorrectable one's, and 4. in the cycle of a replica upset (tmr_err in the next cycle).
    corr_addr, uncorr_addr = base + 10, base + 11
    bench.sram.flip_now(corr_addr, [code_w - 1])
    bench.sram.flip_now(uncorr_addr, [0, code_w - 1])
    corr_slot = read_slot + 4 * frame_len
    uncorr_slot = corr_slot + 4 * frame_len
    bench.rd.push(addr=corr_addr, at=corr_slot)
    bench.rd.push(addr=uncorr_addr, at=uncorr_slot)
    clear_at(corr_slot + READ_LAT - 1)
    clear_at(uncorr_slot + READ_LAT - 1)
    upset_spec = uncorr_slot + 4 * frame_len
    if tmr:
        bench.upset_at(bench.spec_to_bench(upset_spec), "u_mem_port.u_cmd_tmr.replica_q", 1, 0)
    clear_at(upset_spec)
    # 5. A clear held over two corrected responses and one uncorrectable, in consecutive frames.
    held_slot = upset_spec + 4 * frame_len
    held = [base + 20, base + 21, base + 22]
    bench.sram.flip_now(held[0], [1])
    bench.sram.flip_now(held[1], [2, 3])
    bench.sram.flip_now(held[2], [4])
    for index, addr in enumerate(held):
        bench.rd.push(addr=addr, at=held_slot + index * frame_len)
    clear_at(held_slot + READ_LAT - 1, cycles=2 * frame_len + 1)
    end = held_slot + 4 * frame_len + READ_LAT
    await bench.run(end - bench.spec_cycle)

    def at(spec):
        return bench.log[[cyc for cyc, _, _ in bench.log].index(bench.spec_to_bench(spec))][2]

    assert counts(at(read_slot + 1)) == (0, 0, 0), counts(at(read_slot + 1))
    assert counts(at(corr_slot + READ_LAT))[0] == 1 and at(corr_slot + READ_LAT)["corr_pulse"]
    assert counts(at(corr_slot + READ_LAT))[1:] == (0, 0)
    assert counts(at(uncorr_slot + READ_LAT)) == (0, 1, 0)
    assert counts(at(upset_spec + 1)) == (0, 0, int(bool(tmr)))
    last_response = held_slot + 2 * frame_len + READ_LAT
    assert counts(at(last_response)) == (1, 0, 0), counts(at(last_response))
    assert at(last_response)["corr_pulse"]
    # Random traffic with memory and replica upsets and random clears: every cycle the counters
    # are the pulses since the last clear, and never decrease otherwise.
    pool = list(range(100, 160))
    pick = lambda rng: rng.choice(pool)  # noqa: E731
    bench.wr.random_traffic(pick, gap_max=3)
    bench.rd.random_traffic(pick, gap_max=2)
    rng = bench.rng
    start_bench = bench.bench_cycle + 1
    injected = set()
    for offset in range(4, 3000, 7):
        bench.sram.flip_at(start_bench + offset, rng.choice(pool),
                           rng.sample(range(code_w), rng.choice((1, 1, 2))))
    if tmr:
        for offset in range(10, 3000, 23):
            path = rng.choice(TMR_REGISTERS) + ".replica_q"
            width = len(bench.handle(path)) // 3
            bench.upset_at(start_bench + offset, path, rng.randrange(3), rng.randrange(width))
            injected.add(start_bench + offset)
    random_clears = {start_bench}
    for offset in sorted(rng.sample(range(50, 3000), 12)):
        bench.at(start_bench + offset, lambda hooked: setattr(hooked, "count_clr", 1))
        bench.at(start_bench + offset + 1, lambda hooked: setattr(hooked, "count_clr", 0))
        random_clears.add(start_bench + offset)
    bench.count_clr = 1
    await bench.run(1)
    bench.count_clr = 0
    tally = [0, 0, 0]
    previous = None
    await bench.run(3010)
    await bench.drain()
    checked = 0
    for cyc, spec, got in bench.log:
        if cyc <= start_bench:
            continue
        if cyc - 1 in random_clears:
            tally = [0, 0, 0]
        elif previous is not None:
            assert all(now >= before for now, before in zip(counts(got), previous)), \
                f"bench cycle {cyc}: counters {counts(got)} fell from {previous} without count_clr"
        tally[0] += got["corr_pulse"]
        tally[1] += got["uncorr_pulse"]
        tally[2] += int(cyc - 1 in injected)
        assert list(counts(got)) == tally, f"bench cycle {cyc}: counters {counts(got)}, pulses " \
            f"and upsets since the last clear {tally}"
        previous = counts(got)
        checked += 1
    dut._log.info("counter check: %d cycles, %d clears, %d replica upsets, last counts %s",
                  checked, len(random_clears), len(injected), previous)
    assert checked > 3000 and len(bench.events("corr")) > 50 and len(bench.events("uncorr")) > 20
    bench.finish("counter clear")


@cocotb.test()
async def test_counter_saturation(dut):
    """A short COUNT_W build: more corrected and uncorrectable results and replica upsets than
    the counters hold leave them at all ones, where they stay; count_clr with an event in its
    edge restarts each at 1, and they count and saturate again."""
    bench = Bench(dut, seed=431)
    await bench.start()
    count_max = 2 ** bench.params["COUNT_W"] - 1
    code_w, depth, frame_len = bench.code_w, bench.depth, bench.frame_len
    assert count_max < 20, "this test needs a short COUNT_W build"
    events = count_max + 5
    patterns = []
    for index in range(events):
        patterns += [[index % code_w], [index % code_w, (index + 5) % code_w]]
    upsets = []
    if bench.tmr:
        for index in range(events):
            spec = bench.spec_cycle + 20 + 6 * index
            bench.upset_at(bench.spec_to_bench(spec), "u_sched.u_sweep_tmr.replica_q",
                           index % 3, index % bench.addr_w)
            upsets.append(spec)
    await read_patterns(bench, patterns, depth - len(patterns) - 10)
    history = [counts(got) for _, spec, got in bench.log if spec is not None]
    want = (count_max, count_max, count_max if bench.tmr else 0)
    assert history[-1] == want, f"counters {history[-1]}, expected {want}"
    reached = history.index(want)
    assert all(state == want for state in history[reached:]), "a saturated counter moved"
    # Clear with an event at the edge: a corrected read's response, and count again.
    addr = depth - 5
    bench.sram.flip_now(addr, [3])
    slot = (bench.spec_cycle // frame_len + 3) * frame_len + PHASE_READ
    bench.rd.push(addr=addr, at=slot)
    bench.at(bench.spec_to_bench(slot + READ_LAT - 1),
             lambda hooked: setattr(hooked, "count_clr", 1))
    bench.at(bench.spec_to_bench(slot + READ_LAT), lambda hooked: setattr(hooked, "count_clr", 0))
    await bench.run(slot + READ_LAT + 1 - bench.spec_cycle)
    got = bench.log[-2][2]
    assert bench.log[-2][1] == slot + READ_LAT and got["corr_pulse"]
    assert counts(got) == (1, 0, 0), f"after the clear: {counts(got)}"
    await read_patterns(bench, patterns, depth - 2 * len(patterns) - 20)
    assert counts(bench.log[-1][2])[:2] == (count_max, count_max)
    bench.finish(f"counter saturation at {count_max}")
