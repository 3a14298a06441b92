"""Top-level cocotb tests of nibble_scrub against the cycle-by-cycle reference model.

Each test starts from random memory contents (the first of a simulation also from random flop
values, later ones from the previous test's state through reset), compares every output in every
cycle, and fails unless every read's grant-to-data latency is READ_LAT."""

import cocotb

from model import hsiao
from model.top_model import PHASE_WRITEBACK, READ_LAT
from top.tb_top_bench import Bench, ClockProbe


def writeback_cycle(spec_cycle, frame_len):
    """Spec cycle of the memory write of a correction found by a read issued in spec_cycle,
    with the queue empty: the write-back slot of the next frame, pins one cycle later."""
    frame = spec_cycle // frame_len
    return (frame + 1) * frame_len + PHASE_WRITEBACK + 1


def scrub_issue_cycle(bench, addr):
    """Spec cycle of the next scrub read of addr, with scrub_en high from the current cycle on:
    the scrub slot of frame f reads address f mod DEPTH in the first sweep after reset."""
    frame = bench.spec_cycle // bench.frame_len
    sweeps = frame // bench.depth
    target = sweeps * bench.depth + addr
    if target * bench.frame_len + 2 <= bench.spec_cycle:
        target += bench.depth
    return target * bench.frame_len + 2


def in_range(bench):
    return lambda rng: rng.randrange(bench.depth)


def any_addr(bench):
    """Mostly in range; a quarter of the requests at or above DEPTH when that is possible."""
    def pick(rng):
        if bench.depth < 2 ** bench.addr_w and rng.random() < 0.25:
            return rng.randrange(bench.depth, 2 ** bench.addr_w)
        return rng.randrange(bench.depth)
    return pick


def grant_of(client, addr, since=0):
    """The first grant of a request to addr at or after bench cycle since."""
    for bench_cycle, spec_cycle, request in client.grants:
        if request["addr"] == addr and bench_cycle >= since:
            return bench_cycle, spec_cycle, request
    raise AssertionError(f"no grant of address {addr:#x}")


def response_at(bench, bench_cycle):
    for response in bench.responses():
        if response[0] == bench_cycle:
            return response
    raise AssertionError(f"no rd_valid in bench cycle {bench_cycle}")


@cocotb.test()
async def test_write_then_read(dut):
    """Directed writes, then reads of the same words: data back clean, memory holds codewords."""
    bench = Bench(dut, seed=11)
    await bench.start()
    addrs = [0, 1, bench.depth - 1, 1234 % bench.depth, 77, 78]
    datas = {addr: bench.rng.getrandbits(bench.data_w) for addr in addrs}
    for addr in addrs:
        bench.wr.push(addr=addr, data=datas[addr])
    await bench.run_until(lambda: not bench.wr.busy(), 100)
    start = bench.bench_cycle
    for addr in addrs:
        bench.rd.push(addr=addr)
    await bench.drain()
    for addr in addrs:
        assert bench.sram.words[addr] == hsiao.encode(datas[addr], bench.data_w)
        gnt_cycle, _, _ = grant_of(bench.rd, addr, start)
        _, data, corrected, uncorrectable, addr_err = response_at(bench, gnt_cycle + READ_LAT)
        assert (data, corrected, uncorrectable, addr_err) == (datas[addr], 0, 0, 0)
    for gnt_cycle, spec, _ in bench.wr.grants:
        assert bench.phase_of(spec) == 0, "write granted outside the write slot"
    bench.finish("write then read")


async def random_traffic(dut, seed, cycles, sram_init, addr_picker):
    bench = Bench(dut, seed=seed, sram_init=sram_init)
    await bench.start()
    bench.wr.random_traffic(addr_picker(bench), gap_max=5)
    bench.rd.random_traffic(addr_picker(bench), gap_max=5)
    # scrub_en toggles now and then; queued write-backs must still drain.
    for start in range(300, cycles, 700):
        bench.at(bench.bench_cycle + start, lambda hooked: setattr(hooked, "scrub_en", 0))
        bench.at(bench.bench_cycle + start + 97, lambda hooked: setattr(hooked, "scrub_en", 1))
    await bench.run(cycles)
    await bench.drain()
    raised_phases = {bench.phase_of(spec) for _, spec, _ in bench.rd.grants}
    assert raised_phases == {1}, "reads granted outside the read slot"
    return bench


@cocotb.test()
async def test_random_traffic(dut):
    """Random reads and writes raised at every phase, three fixed seeds; one seed starts from
    power-up memory contents (random bits), so the sweep meets every kind of error. The three
    benches share one clock, which a probe checks for a steady period throughout."""
    probe = ClockProbe(dut)
    for seed, init in ((1, "raw"), (2, "codewords"), (3, "codewords")):
        bench = await random_traffic(dut, seed, 2500, init, any_addr)
        bench.finish(f"random traffic seed {seed} ({init})")
        if init == "raw":
            assert bench.events("corr") and bench.events("uncorr"), \
                "power-up contents should give corrections and uncorrectable words"
    probe.check("random traffic")


async def single_upset_by_read(bench, addr, bits):
    """Flip bits of a word, read it through the client port; returns grant and response."""
    original = bench.sram.words[addr]
    bench.sram.flip_now(addr, bits)
    start = bench.bench_cycle
    bench.rd.push(addr=addr)
    await bench.drain()
    gnt_cycle, gnt_spec, _ = grant_of(bench.rd, addr, start)
    response = response_at(bench, gnt_cycle + READ_LAT)
    return original, gnt_cycle, gnt_spec, response


def report_at(bench, name, bench_cycle):
    for cyc, got in bench.pulses(name):
        if cyc == bench_cycle:
            return got
    raise AssertionError(f"no {name} in bench cycle {bench_cycle}")


@cocotb.test()
async def test_single_bit_upsets(dut):
    """One bit wrong in data, and one in check bits only: corrected by a client read and by the
    scrub, reported, written back in the specified slot, memory corrected afterwards."""
    bench = Bench(dut, seed=21)
    await bench.start()
    data_w = bench.data_w
    check_bit = data_w + 3
    for label, bit in (("data", 5), ("check", check_bit)):
        # Client read: a word the sweep will not reach during the test.
        addr = bench.depth - 10 - bit % 7
        original, gnt_cycle, gnt_spec, response = await single_upset_by_read(bench, addr, [bit])
        _, data, corrected, uncorrectable, addr_err = response
        assert (data, corrected, uncorrectable, addr_err) == (original & ((1 << data_w) - 1),
                                                              1, 0, 0), label
        report = report_at(bench, "corr_pulse", gnt_cycle + READ_LAT)
        assert report["corr_addr"] == addr and report["err_from_scrub"] == 0
        writes = bench.mem_writes(addr, since=gnt_cycle)
        expected_cycle = bench.spec_to_bench(writeback_cycle(gnt_spec, bench.frame_len))
        assert [(cyc, acc_addr) for cyc, _, acc_addr in writes] == [(expected_cycle, addr)], \
            f"{label}: write-back {writes}, expected one in bench cycle {expected_cycle}"
        assert bench.sram.words[addr] == original

        # Scrub: a word the sweep reaches soon.
        addr = (bench.spec_cycle // bench.frame_len + 12) % bench.depth
        original = bench.sram.words[addr]
        issue = scrub_issue_cycle(bench, addr)
        bench.sram.flip_at(bench.spec_to_bench(issue) - 3, addr, [bit])
        since = bench.bench_cycle
        await bench.run(issue - bench.spec_cycle + 4 * bench.frame_len)
        report = report_at(bench, "corr_pulse", bench.spec_to_bench(issue + READ_LAT))
        assert report["corr_addr"] == addr and report["err_from_scrub"] == 1
        writes = bench.mem_writes(addr, since=since)
        expected_cycle = bench.spec_to_bench(writeback_cycle(issue, bench.frame_len))
        assert [(cyc, acc_addr) for cyc, _, acc_addr in writes] == [(expected_cycle, addr)], \
            f"{label} scrub: write-back {writes}, expected one in bench cycle {expected_cycle}"
        assert bench.sram.words[addr] == original
    bench.finish("single-bit upsets")


@cocotb.test()
async def test_double_bit_upsets(dut):
    """Two bits wrong: flagged to the client with the raw bits, reported, never written back."""
    bench = Bench(dut, seed=31)
    await bench.start()
    data_w = bench.data_w
    for bits in ([2, 9], [1, data_w + 1], [data_w, data_w + 2]):
        addr = bench.depth - 40 - bits[0]
        original, gnt_cycle, _, response = await single_upset_by_read(bench, addr, bits)
        corrupted = bench.sram.words[addr]
        _, data, corrected, uncorrectable, addr_err = response
        assert (data, corrected, uncorrectable, addr_err) == (corrupted & ((1 << data_w) - 1),
                                                              0, 1, 0)
        report = report_at(bench, "uncorr_pulse", gnt_cycle + READ_LAT)
        assert report["uncorr_addr"] == addr and report["err_from_scrub"] == 0
        await bench.run(4 * bench.frame_len)
        assert not bench.mem_writes(addr, since=gnt_cycle), "uncorrectable word written back"
        assert bench.sram.words[addr] == corrupted

        addr = (bench.spec_cycle // bench.frame_len + 10) % bench.depth
        issue = scrub_issue_cycle(bench, addr)
        bench.sram.flip_now(addr, bits)
        corrupted = bench.sram.words[addr]
        since = bench.bench_cycle
        await bench.run(issue - bench.spec_cycle + 5 * bench.frame_len)
        report = report_at(bench, "uncorr_pulse", bench.spec_to_bench(issue + READ_LAT))
        assert report["uncorr_addr"] == addr and report["err_from_scrub"] == 1
        assert not bench.mem_writes(addr, since=since), "uncorrectable word written back"
        assert bench.sram.words[addr] == corrupted
    bench.finish("double-bit upsets")


@cocotb.test()
async def test_upsets_mid_frame(dut):
    """Upsets of one and two bits injected at every phase during random traffic over a small
    address pool that both clients and the sweep visit; latency stays READ_LAT."""
    bench = Bench(dut, seed=41)
    await bench.start()
    pool = list(range(0, 48))
    pick = lambda rng: rng.choice(pool)  # noqa: E731
    bench.wr.random_traffic(pick, gap_max=4)
    bench.rd.random_traffic(pick, gap_max=2)
    cycles = 2400
    rng = bench.rng
    for offset in range(5, cycles, 7):
        width = 1 if rng.random() < 0.7 else 2
        bits = rng.sample(range(bench.code_w), width)
        bench.sram.flip_at(bench.bench_cycle + offset, rng.choice(pool), bits)
    await bench.run(cycles)
    await bench.drain()
    client_corr = [event for event in bench.events("corr") if not event[3]]
    scrub_corr = [event for event in bench.events("corr") if event[3]]
    assert client_corr and scrub_corr and bench.events("uncorr")
    bench.finish("upsets mid-frame")


@cocotb.test()
async def test_write_inject(dut):
    """wr_inject stores one- and two-bit errors through the port; reads find them."""
    bench = Bench(dut, seed=51)
    await bench.start()
    data_w = bench.data_w
    cases = [(bench.depth - 3, 1 << 4, "corrected"),
             (bench.depth - 4, 1 << (data_w + 2), "corrected"),
             (bench.depth - 5, (1 << 0) | (1 << (data_w + 4)), "uncorrectable"),
             (bench.depth - 6, 0, "clean")]
    datas = {}
    for addr, mask, _ in cases:
        datas[addr] = bench.rng.getrandbits(data_w)
        bench.wr.push(addr=addr, data=datas[addr], inject=mask)
    await bench.run_until(lambda: not bench.wr.busy(), 100)
    await bench.run(2)
    for addr, mask, _ in cases:
        assert bench.sram.words[addr] == hsiao.encode(datas[addr], data_w) ^ mask
    start = bench.bench_cycle
    for addr, _, _ in cases:
        bench.rd.push(addr=addr)
    await bench.drain()
    for addr, mask, status in cases:
        gnt_cycle, _, _ = grant_of(bench.rd, addr, start)
        _, data, corrected, uncorrectable, _ = response_at(bench, gnt_cycle + READ_LAT)
        if status == "uncorrectable":
            assert (data, uncorrectable) == ((datas[addr] ^ mask) & ((1 << data_w) - 1), 1)
            assert bench.sram.words[addr] == hsiao.encode(datas[addr], data_w) ^ mask
        else:
            assert (data, corrected) == (datas[addr], int(status == "corrected"))
            assert bench.sram.words[addr] == hsiao.encode(datas[addr], data_w)
    bench.finish("write inject")


@cocotb.test()
async def test_full_sweep(dut):
    """sweep_done every DEPTH * FRAME_LEN cycles; every address scrubbed once per sweep."""
    bench = Bench(dut, seed=61)
    bench.keep_log = False
    await bench.start()
    bench.wr.random_traffic(in_range(bench), gap_max=40)
    bench.rd.random_traffic(in_range(bench), gap_max=40)
    period = bench.depth * bench.frame_len
    done_cycles = []
    scrub_reads = {}
    for _ in range(2 * period + 2 * bench.frame_len + 8):
        await bench.one_cycle()
        spec = bench.spec_cycle
        if int(dut.sweep_done.value):
            done_cycles.append(spec)
        # A scrub read is on the pins in the cycle after the scrub slot.
        if int(dut.mem_en.value) and not int(dut.mem_we.value) and spec is not None \
                and bench.phase_of(spec - 1) == 2 and len(done_cycles) == 1:
            addr = int(dut.mem_addr.value)
            scrub_reads[addr] = scrub_reads.get(addr, 0) + 1
    await bench.drain()
    dut._log.info("sweep_done in spec cycles %s", done_cycles)
    assert len(done_cycles) == 2, f"sweep_done pulses {done_cycles}"
    measured = done_cycles[1] - done_cycles[0]
    dut._log.info("sweep period measured: %d cycles (target %d)", measured, period)
    assert measured == period
    first_done = (bench.depth - 1) * bench.frame_len + 2 + READ_LAT
    assert done_cycles[0] == first_done, f"first sweep_done at {done_cycles[0]}, not {first_done}"
    assert sorted(scrub_reads) == list(range(bench.depth)), "an address was not scrubbed"
    assert set(scrub_reads.values()) == {1}, "an address was scrubbed more than once"
    bench.finish("full sweep")


@cocotb.test()
async def test_reset_mid_frame(dut):
    """Reset asserted at every phase in the middle of random traffic, requests held across it."""
    bench = Bench(dut, seed=71)
    await bench.start()
    bench.wr.random_traffic(in_range(bench), gap_max=3)
    bench.rd.random_traffic(in_range(bench), gap_max=3)
    for phase in range(bench.frame_len):
        await bench.run(150 + bench.rng.randrange(40))
        while bench.phase_of(bench.spec_cycle + 1) != phase:
            await bench.one_cycle()
        await bench.reset(1 + phase % 3)
    await bench.run(300)
    await bench.drain()
    bench.finish("reset mid-frame")


@cocotb.test()
async def test_out_of_range(dut):
    """Addresses at or above DEPTH: granted on schedule, error response, no memory access."""
    bench = Bench(dut, seed=81)
    if bench.depth == 2 ** bench.addr_w:
        raise AssertionError("this build has no address at or above DEPTH")
    await bench.start()
    top = 2 ** bench.addr_w - 1
    bad = [bench.depth, bench.depth + 1, top]
    for addr in bad:
        bench.wr.push(addr=addr, data=bench.rng.getrandbits(bench.data_w))
        bench.rd.push(addr=addr)
    await bench.drain()
    for addr in bad:
        gnt_cycle, gnt_spec, _ = grant_of(bench.wr, addr)
        assert bench.phase_of(gnt_spec) == 0
        assert bench.log[[cyc for cyc, _, _ in bench.log].index(gnt_cycle + 1)][2]["wr_addr_err"]
        gnt_cycle, gnt_spec, _ = grant_of(bench.rd, addr)
        assert bench.phase_of(gnt_spec) == 1
        _, data, corrected, uncorrectable, addr_err = response_at(bench, gnt_cycle + READ_LAT)
        assert (data, corrected, uncorrectable, addr_err) == (0, 0, 0, 1)
        # Memory pins stay idle in the cycle after each out-of-range grant.
        assert not [acc for acc in bench.sram.accesses if acc[0] == gnt_cycle + 1]
    bench.finish("out of range")
