"""Memory initialization sweep of nibble_scrub at the top level: from power-up SRAM contents,
with clients running, with init_req repeated while busy, with reset in mid-initialization, and
with single-replica upsets of the initialization flag and of the sweep pointer during it.

The shared bench compares every output with the model in every cycle; these tests add the
initialization timing, the memory contents and the sweep afterwards that the specification
states, computed here from its formulas."""

import cocotb

from model import hsiao
from model.top_model import PHASE_SCRUB, PHASE_WRITE, PHASE_WRITEBACK, READ_LAT
from top.tb_top_bench import Bench

INIT_TMR = "u_sched.u_init_tmr.replica_q"
SWEEP_TMR = "u_sched.u_sweep_tmr.replica_q"
# Memory access of a slot's operation: one cycle after the slot.
PINS_DELAY = 1


class InitBench(Bench):
    """The shared bench, recording per spec cycle only what the initialization tests check."""

    def __init__(self, dut, seed, sram_init="raw"):
        super().__init__(dut, seed, sram_init)
        self.keep_log = False
        self.busy_cycles = []           # spec cycles with init_busy high
        self.done_cycles = []           # spec cycles with init_done high
        self.reports = []               # (spec cycle, "corr" or "uncorr", address, from scrub)
        self.sweep_dones = []
        self.tmr_errs = []
        self.writes = []                # (spec cycle on the pins, address, codeword)
        self.reads = []                 # (spec cycle on the pins, address)
        self.responses = []             # (spec cycle, rd_data, corrected, uncorrectable, addr_err)
        self.last = {}

    def compare(self, got, expected, spec):
        super().compare(got, expected, spec)
        self.last = got
        if spec is None:
            return
        if got["init_busy"]:
            self.busy_cycles.append(spec)
        if got["init_done"]:
            self.done_cycles.append(spec)
        if got["corr_pulse"]:
            self.reports.append((spec, "corr", got["corr_addr"], got["err_from_scrub"]))
        if got["uncorr_pulse"]:
            self.reports.append((spec, "uncorr", got["uncorr_addr"], got["err_from_scrub"]))
        if got["sweep_done"]:
            self.sweep_dones.append(spec)
        if got["tmr_err"]:
            self.tmr_errs.append(spec)
        if got["rd_valid"]:
            self.responses.append((spec, got["rd_data"], got["rd_corrected"],
                                   got["rd_uncorrectable"], got["rd_addr_err"]))
        if got["mem_en"] and got["mem_we"]:
            self.writes.append((spec, got["mem_addr"], got["mem_wdata"]))
        elif got["mem_en"]:
            self.reads.append((spec, got["mem_addr"]))

    def clear_records(self):
        for name in ("busy_cycles", "done_cycles", "reports", "sweep_dones", "tmr_errs",
                     "writes", "reads", "responses"):
            setattr(self, name, [])

    @property
    def init_codeword(self):
        return hsiao.encode(self.params["INIT_DATA"], self.data_w)

    def pulse_init_req(self, spec, cycles=1):
        """init_req high for cycles spec cycles from spec on (after the current reset)."""
        self.at(self.spec_to_bench(spec), lambda bench: setattr(bench, "init_req", 1))
        self.at(self.spec_to_bench(spec + cycles), lambda bench: setattr(bench, "init_req", 0))

    async def run_to(self, spec):
        """Run until the current cycle is spec."""
        assert self.spec_cycle < spec, f"cycle {spec} already passed"
        await self.run(spec - self.spec_cycle)

    def next_phase_cycle(self, after, phase):
        """First spec cycle after cycle after whose phase is phase."""
        step = (phase - after) % self.frame_len
        return after + (step if step else self.frame_len)


def init_timing(bench, start):
    """(W, B) of an initialization started in cycle start: the first write-back slot after it
    and the last write-back slot of the initialization, B = W + (DEPTH-1) * FRAME_LEN."""
    first = bench.next_phase_cycle(start, PHASE_WRITEBACK)
    return first, first + (bench.depth - 1) * bench.frame_len


def expected_init_writes(bench, start, until=None):
    """(pins cycle, address, INIT_CODEWORD) of every initialization write of the one started in
    start, up to the pins cycle until."""
    first, _ = init_timing(bench, start)
    writes = [(first + n * bench.frame_len + PINS_DELAY, n, bench.init_codeword)
              for n in range(bench.depth)]
    return [write for write in writes if until is None or write[0] <= until]


def check_init_run(bench, start, label):
    """The busy window, the initialization writes on the pins and init_done of the one
    initialization started in start, against the specification's cycle table."""
    first, last = init_timing(bench, start)
    busy = [cyc for cyc in bench.busy_cycles if start < cyc <= last + 1]
    assert busy == list(range(start + 1, last + 1)), \
        f"{label}: init_busy from {busy[:1]} to {busy[-1:]} ({len(busy)} cycles), " \
        f"expected {start + 1} to {last} ({last - start} cycles)"
    done = [cyc for cyc in bench.done_cycles if cyc > start]
    assert done[:1] == [last + 2], f"{label}: init_done in {done[:3]}, expected {last + 2}"
    # Initialization writes: on the pins in the cycle after a write-back slot.
    # A write-back issued in T itself is on the pins in T+1, before the first of them.
    window = [write for write in bench.writes if start + PINS_DELAY < write[0] <= last + PINS_DELAY
              and (write[0] - PINS_DELAY) % bench.frame_len == PHASE_WRITEBACK]
    others = [write for write in bench.writes if start + PINS_DELAY < write[0] <= last + PINS_DELAY
              and (write[0] - PINS_DELAY) % bench.frame_len != PHASE_WRITE
              and (write[0] - PINS_DELAY) % bench.frame_len != PHASE_WRITEBACK]
    assert not others, f"{label}: writes outside write and write-back slots {others[:4]}"
    expected = expected_init_writes(bench, start)
    assert window == expected, \
        f"{label}: {len(window)} writes in the initialization window, {len(expected)} expected; " \
        f"first difference {next((pair for pair in zip(window, expected) if pair[0] != pair[1]), None)}"
    scrub_reads = [read for read in bench.reads if start + 1 < read[0] <= last + PINS_DELAY
                   and (read[0] - PINS_DELAY) % bench.frame_len == PHASE_SCRUB]
    assert not scrub_reads, f"{label}: scrub reads while busy {scrub_reads[:4]}"
    bench.dut._log.info("%s: init_req in cycle %d (phase %d), init_busy %d cycles, first write "
                        "slot %d, last %d, init_done in cycle %d", label, start,
                        bench.phase_of(start), len(busy), first, last, done[0])
    return first, last


@cocotb.test()
async def test_init_power_up(dut):
    """From raw random SRAM contents: every word holds the INIT_DATA codeword afterwards,
    init_busy is high from T+1 to B, init_done pulses in B+2 only, scrub slots idle while busy,
    the sweep restarts at address 0 and the next full sweep reports nothing."""
    bench = InitBench(dut, seed=301, sram_init="raw")
    await bench.start()
    frame_len, depth = bench.frame_len, bench.depth
    # The sweep meets power-up words before the initialization: reports and counts.
    await bench.run(40 * frame_len)
    assert any(kind == "uncorr" for _, kind, _, _ in bench.reports), "no power-up report"
    start = bench.next_phase_cycle(bench.spec_cycle + 4, 1)
    bench.pulse_init_req(start)
    _, last = init_timing(bench, start)
    await bench.run_to(last + 4)
    check_init_run(bench, start, "power-up initialization")
    wrong = [addr for addr, word in enumerate(bench.sram.words) if word != bench.init_codeword]
    assert not wrong, f"{len(wrong)} words without the initialization codeword, first {wrong[:4]}"
    # Reads issued up to T report as usual; nothing after them.
    late = [report for report in bench.reports if report[0] > start + READ_LAT]
    assert not late, f"reports after the initialization started: {late[:4]}"
    counts = (bench.last["corr_count"], bench.last["uncorr_count"])
    # The next full sweep, from address 0, reports nothing; then client reads of random words.
    first_scrub = bench.next_phase_cycle(last, PHASE_SCRUB)
    sweep_end = first_scrub + (depth - 1) * frame_len + READ_LAT
    await bench.run_to(sweep_end + 2)
    sweep_reads = [read for read in bench.reads if read[0] > last
                   and (read[0] - PINS_DELAY) % frame_len == PHASE_SCRUB]
    assert sweep_reads[0] == (first_scrub + PINS_DELAY, 0), \
        f"first scrub read after the initialization {sweep_reads[:1]}, expected address 0 in " \
        f"cycle {first_scrub + PINS_DELAY}"
    assert [addr for _, addr in sweep_reads[:depth]] == list(range(depth)), "sweep out of order"
    assert [cyc for cyc in bench.sweep_dones if cyc > last] == [sweep_end], \
        f"sweep_done {bench.sweep_dones}, expected {sweep_end}"
    late = [report for report in bench.reports if report[0] > start + READ_LAT]
    assert not late, f"the sweep after the initialization reported {late[:4]}"
    assert (bench.last["corr_count"], bench.last["uncorr_count"]) == counts
    since = bench.spec_cycle
    for _ in range(8):
        bench.rd.push(addr=bench.rng.randrange(depth))
    await bench.drain()
    answers = [response[1:] for response in bench.responses if response[0] > since]
    assert answers == [(bench.params["INIT_DATA"], 0, 0, 0)] * 8, answers
    bench.finish("power-up initialization")


@cocotb.test()
async def test_init_clients_and_requests_while_busy(dut):
    """Random client writes and reads during an initialization are granted on schedule with the
    latency scoreboard running; init_req strobes while busy (in T+1, in B and at random) and a
    level held high for a while start nothing; each word ends with the INIT_DATA codeword unless
    a client write was granted at or after its initialization write slot."""
    bench = InitBench(dut, seed=311, sram_init="raw")
    await bench.start()
    frame_len, depth = bench.frame_len, bench.depth

    def any_addr(rng):
        if depth < 2 ** bench.addr_w and rng.random() < 0.1:
            return rng.randrange(depth, 2 ** bench.addr_w)
        return rng.randrange(depth)

    bench.wr.random_traffic(any_addr, gap_max=6)
    bench.rd.random_traffic(any_addr, gap_max=6)
    await bench.run(30 * frame_len)
    start = bench.next_phase_cycle(bench.spec_cycle + 2, 2)
    first, last = init_timing(bench, start)
    # A held level from T on, strobes in T+1, at random while busy and in B.
    bench.pulse_init_req(start, cycles=40)
    for spec in [start + 41, last] + sorted(bench.rng.sample(range(start + 50, last - 10), 30)):
        bench.pulse_init_req(spec)
    since_bench = bench.bench_cycle
    await bench.run_to(last + 4)
    bench.wr.stop()
    bench.rd.stop()
    await bench.run_until(lambda: not bench.wr.busy() and not bench.rd.busy(), 200)
    await bench.run(READ_LAT + 2 * frame_len)
    check_init_run(bench, start, "initialization with clients")
    assert len(bench.done_cycles) == 1 and len(bench.events("init_start")) == 1, \
        f"init_done {bench.done_cycles}, starts {bench.events('init_start')}"
    # Grants on schedule: every write in a write slot, every read in a read slot.
    writes = [grant for grant in bench.wr.grants if grant[0] >= since_bench]
    reads = [grant for grant in bench.rd.grants if grant[0] >= since_bench]
    assert {bench.phase_of(spec) for _, spec, _ in writes} == {0}
    assert {bench.phase_of(spec) for _, spec, _ in reads} == {1}
    during = [spec for _, spec, _ in writes if start < spec <= last]
    assert len(during) > 100, f"only {len(during)} client writes during the initialization"
    # Memory: INIT_CODEWORD unless a client wrote the word at or after its write slot.
    expected = {addr: bench.init_codeword for addr in range(depth)}
    for _, spec, request in sorted(bench.wr.grants, key=lambda grant: grant[1]):
        addr = request["addr"]
        if addr < depth and spec >= first + addr * frame_len:
            expected[addr] = hsiao.encode(request["data"], bench.data_w) ^ request["inject"]
    wrong = [addr for addr in range(depth) if bench.sram.words[addr] != expected[addr]]
    assert not wrong, f"{len(wrong)} words differ from the usage rule, first {wrong[:4]}"
    overwritten = sum(1 for _, spec, request in writes if request["addr"] < depth
                      and start < spec < first + request["addr"] * frame_len)
    kept = sum(1 for _, spec, request in writes if request["addr"] < depth
               and spec >= first + request["addr"] * frame_len)
    dut._log.info("clients during the initialization: %d writes, %d reads granted; %d client "
                  "writes overwritten by it, %d kept", len(writes), len(reads), overwritten, kept)
    assert overwritten > 20 and kept > 20, (overwritten, kept)
    bench.finish("initialization with clients")


@cocotb.test()
async def test_init_reset_mid(dut):
    """Reset in mid-initialization at every phase aborts it without init_done: the words
    already written hold INIT_CODEWORD, the rest keep their power-up contents; a new init_req
    starts again from address 0 and runs to the end. Then init_req held through B+1 starts the
    next initialization at once while the first one's init_done still pulses in B+2."""
    bench = InitBench(dut, seed=321, sram_init="raw")
    await bench.start()
    frame_len, depth = bench.frame_len, bench.depth
    # Scrub off, so that no write-back changes a word between the snapshots and the checks.
    bench.scrub_en = 0
    await bench.run(4 * frame_len)
    for attempt in range(frame_len + 1):
        before = list(bench.sram.words)
        start = bench.spec_cycle + 3 + attempt
        bench.pulse_init_req(start)
        first, _ = init_timing(bench, start)
        reset_at = first + bench.rng.randrange(20, 120) * frame_len + attempt % frame_len
        await bench.run_to(reset_at - 1)
        written = expected_init_writes(bench, start, until=reset_at - 1)
        await bench.reset(1 + attempt % 3)
        await bench.run(2)
        assert bench.spec_cycle == 0
        assert not bench.done_cycles, "init_done after an aborted initialization"
        assert not bench.last["init_busy"], "init_busy after reset"
        for addr in range(depth):
            want = bench.init_codeword if addr < len(written) else before[addr]
            assert bench.sram.words[addr] == want, \
                f"attempt {attempt}: word {addr:#x} after the abort, {len(written)} written"
        dut._log.info("reset %d cycles after the start (phase %d): %d words written",
                      reset_at - start, bench.phase_of(reset_at), len(written))
        bench.clear_records()
        await bench.run(bench.rng.randrange(3, 40))
    # A complete initialization after the aborted ones, from address 0.
    start = bench.spec_cycle + 5
    _, last = init_timing(bench, start)
    bench.pulse_init_req(start, cycles=last + 2 - start)
    await bench.run_to(last + 2 * frame_len + 4)
    check_init_run(bench, start, "initialization after aborts")
    assert all(word == bench.init_codeword for word in bench.sram.words)
    # init_req held through B+1: the next one starts at T = B+1, init_busy low only in B+1.
    assert last + 1 not in bench.busy_cycles and last + 2 in bench.busy_cycles
    assert bench.done_cycles == [last + 2], bench.done_cycles
    second_first, _ = init_timing(bench, last + 1)
    restarted = [write for write in bench.writes if write[0] > last + PINS_DELAY]
    assert restarted[:2] == expected_init_writes(bench, last + 1)[:2], restarted[:2]
    assert restarted[0][0] == second_first + PINS_DELAY
    await bench.run(20 * frame_len)
    await bench.reset(2)
    await bench.run(2)
    bench.rd.push(addr=depth - 1)
    bench.rd.push(addr=0)
    await bench.drain()
    assert [response[1:] for response in bench.responses[-2:]] == \
        [(bench.params["INIT_DATA"], 0, 0, 0)] * 2
    bench.finish("reset in mid-initialization")


@cocotb.test()
async def test_init_reset_after_busy_falls(dut):
    """Reset in cycle B+1, the cycle after init_busy falls, with the last initialization write
    on the memory pins: mem_en falls at once, so address DEPTH-1 keeps what it held, every
    other word holds INIT_CODEWORD, and init_done does not pulse. Afterwards address DEPTH-1
    reads back as its old word decodes, address 0 as INIT_DATA."""
    bench = InitBench(dut, seed=331, sram_init="raw")
    await bench.start()
    frame_len, depth = bench.frame_len, bench.depth
    # No client traffic and the sweep off before the start, so that only the initialization
    # writes the memory; the sweep is idle during it whatever scrub_en says.
    bench.scrub_en = 0
    await bench.run(3 * frame_len)
    start = bench.spec_cycle + 3
    _, last = init_timing(bench, start)
    bench.pulse_init_req(start)
    await bench.run_to(start)
    before = list(bench.sram.words)
    assert before[depth - 1] != bench.init_codeword, "the last word already holds INIT_CODEWORD"
    await bench.run_to(last)
    assert bench.last["init_busy"] and last in bench.busy_cycles, "init_busy low in cycle B"
    await bench.reset(2)
    reset_bench = bench.bench_cycle
    await bench.run(2 * frame_len)
    assert not bench.done_cycles, f"init_done in {bench.done_cycles} after a reset in B+1"
    last_writes = [access for access in bench.sram.accesses
                   if access[1] and access[2] == depth - 1]
    assert not last_writes, f"address DEPTH-1 written: {last_writes}"
    assert bench.sram.words[depth - 1] == before[depth - 1], "address DEPTH-1 changed"
    wrong = [addr for addr in range(depth - 1) if bench.sram.words[addr] != bench.init_codeword]
    assert not wrong, f"{len(wrong)} words below DEPTH-1 without INIT_CODEWORD, first {wrong[:4]}"
    writes = [write for write in bench.writes if write[0] > start]
    penultimate = (last - frame_len + PINS_DELAY, depth - 2, bench.init_codeword)
    assert writes[-1:] == [penultimate], \
        f"last write on the pins {writes[-1:]}, expected {penultimate}"
    dut._log.info("reset in cycle B+1 = %d (bench cycle %d): %d initialization writes stored, "
                  "DEPTH-1 kept, no init_done", last + 1, reset_bench - 1, len(writes))
    # The last word reads back as it was before the initialization, the first as INIT_DATA.
    bench.scrub_en = 1
    bench.rd.push(addr=depth - 1)
    bench.rd.push(addr=0)
    await bench.drain()
    raw = before[depth - 1]
    status, data, _ = hsiao.decode(raw, bench.data_w)
    last_response, first_response = (response[1:] for response in bench.responses[-2:])
    assert last_response == (data, int(status == hsiao.CORRECTED),
                             int(status == hsiao.UNCORRECTABLE), 0), \
        f"read of DEPTH-1 gave {last_response} for the power-up word {raw:#x}"
    assert first_response == (bench.params["INIT_DATA"], 0, 0, 0), \
        f"read of address 0 gave {first_response}"
    bench.finish("reset in the cycle after init_busy falls")


@cocotb.test()
async def test_init_req_in_release_cycle(dut):
    """init_req high in the reset-release cycle only (rst_n high, sampled high at its end, the
    flops still at their reset values): the initialization starts there (T = the release cycle,
    phase FRAME_LEN-1), init_busy is high from cycle 0 to B, the writes run from address 0 in
    every write-back slot from cycle 3 on, and init_done pulses in B+2. init_req high in the
    reset cycles before it starts nothing by itself."""
    bench = InitBench(dut, seed=341, sram_init="raw")
    await bench.start()
    frame_len, depth = bench.frame_len, bench.depth
    await bench.run(6 * frame_len + 1)
    bench.rst_n = 0
    await bench.run(2)
    bench.init_req = 1
    await bench.run(1)
    bench.rst_n = 1
    bench.clear_records()
    await bench.run(1)
    assert bench.spec_cycle is None, "the release cycle was numbered"
    assert not bench.last["init_busy"]
    bench.init_req = 0
    await bench.run(1)
    assert bench.spec_cycle == 0
    assert bench.last["init_busy"], "init_busy low in cycle 0 after init_req in the release cycle"
    start = -1
    _, last = init_timing(bench, start)
    await bench.run_to(last + 2 * frame_len + 4)
    check_init_run(bench, start, "init_req in the reset-release cycle")
    assert bench.done_cycles == [last + 2], bench.done_cycles
    assert len(bench.events("init_start")) == 1
    wrong = [addr for addr, word in enumerate(bench.sram.words) if word != bench.init_codeword]
    assert not wrong, f"{len(wrong)} words without the initialization codeword, first {wrong[:4]}"
    bench.rd.push(addr=depth - 1)
    bench.rd.push(addr=0)
    await bench.drain()
    assert [response[1:] for response in bench.responses[-2:]] == \
        [(bench.params["INIT_DATA"], 0, 0, 0)] * 2
    bench.finish("init_req in the reset-release cycle")


@cocotb.test()
async def test_init_tmr_upsets(dut):
    """Single-replica upsets of the initialization flag and of the sweep pointer in the cycles
    around the start, the first and last write slots and the end, and at random during the
    initialization, with clients running: every port follows the upset-free model except
    tmr_err, which pulses once per upset, and upset_count counts them all."""
    bench = InitBench(dut, seed=331, sram_init="raw")
    if not bench.tmr:
        raise AssertionError("this test needs TMR_CTRL = 1")
    await bench.start()
    frame_len, depth, addr_w = bench.frame_len, bench.depth, bench.addr_w
    pick = lambda rng: rng.randrange(depth)  # noqa: E731
    bench.wr.random_traffic(pick, gap_max=8)
    bench.rd.random_traffic(pick, gap_max=8)
    await bench.run(10 * frame_len)
    bench.count_clr = 1
    await bench.run(1)
    bench.count_clr = 0
    start = bench.next_phase_cycle(bench.spec_cycle + 30, 3)
    first, last = init_timing(bench, start)
    rng = bench.rng
    # (spec cycle, register, replica, bit): each cycle near a boundary gets one upset, every
    # replica of both registers in turn, the pointer's top and bottom bits included.
    marks = [start - 1, start, start + 1, start + 2, first - 1, first, first + 1,
             first + frame_len, last - frame_len, last - 1, last, last + 1, last + 2, last + 3]
    upsets = []
    for index, spec in enumerate(marks):
        if index % 2:
            upsets.append((spec, INIT_TMR, index % 3, 0))
        else:
            upsets.append((spec, SWEEP_TMR, index % 3, (0, addr_w - 1, index % addr_w)[index % 3]))
    spaced = range(first + 3 * frame_len, last - 2 * frame_len, 37)
    for spec in sorted(rng.sample(list(spaced), 300)):
        if rng.random() < 0.5:
            upsets.append((spec, INIT_TMR, rng.randrange(3), 0))
        else:
            upsets.append((spec, SWEEP_TMR, rng.randrange(3), rng.randrange(addr_w)))
    upsets.sort()
    # Marks one cycle apart stay apart: each leaves its own tmr_err cycle.
    assert len({spec for spec, _, _, _ in upsets}) == len(upsets)
    for spec, path, replica, bit in upsets:
        bench.upset_at(bench.spec_to_bench(spec), path, replica, bit)
    bench.pulse_init_req(start)
    await bench.run_to(last + 4 * frame_len)
    bench.wr.stop()
    bench.rd.stop()
    await bench.run_until(lambda: not bench.wr.busy() and not bench.rd.busy(), 200)
    await bench.run(READ_LAT + 2 * frame_len)
    check_init_run(bench, start, "initialization with replica upsets")
    expected_errs = [spec + 1 for spec, _, _, _ in upsets]
    assert bench.tmr_errs == expected_errs, \
        f"tmr_err in {len(bench.tmr_errs)} cycles for {len(upsets)} upsets; first difference " \
        f"{next((pair for pair in zip(bench.tmr_errs, expected_errs) if pair[0] != pair[1]), None)}"
    assert bench.last["upset_count"] == len(upsets), \
        f"upset_count {bench.last['upset_count']} after {len(upsets)} upsets"
    dut._log.info("initialization with %d single-replica upsets: tmr_err %d cycles, "
                  "upset_count %d", len(upsets), len(bench.tmr_errs), bench.last["upset_count"])
    bench.finish("initialization with replica upsets")


@cocotb.test()
async def test_init_last_read_not_written_back(dut):
    """The last client read of an initialization: word DEPTH-1 holds the codeword of some data
    X with one bit flipped; init_req in cycle 3 (phase 3, init_busy low), so T = 3, W the next
    write-back slot and B = W + (DEPTH-1) * FRAME_LEN (W = 7, B = 16387 at the defaults). A read
    of DEPTH-1 raised in the last read slot before B, with init_busy high, is granted there and
    returns X with rd_corrected READ_LAT later; its result leaves stage S in B+2, after init_busy
    has fallen, but a client read granted while init_busy is high carries wb_ok low: nothing is
    written back, word DEPTH-1 keeps INIT_CODEWORD, and no write is on the pins after the last
    initialization write."""
    bench = InitBench(dut, seed=351, sram_init="codewords")
    await bench.start()
    frame_len, depth, data_w = bench.frame_len, bench.depth, bench.data_w
    last_addr = depth - 1
    data = bench.rng.getrandbits(data_w)
    bit = bench.rng.randrange(bench.code_w)
    bench.sram.words[last_addr] = hsiao.encode(data, data_w) ^ (1 << bit)
    start = 3
    assert bench.phase_of(start) == PHASE_WRITEBACK
    first, last = init_timing(bench, start)
    if (frame_len, depth) == (4, 4096):
        assert (first, last) == (7, 16387), (first, last)
    grant = max(cyc for cyc in range(last - frame_len, last) if bench.phase_of(cyc) == 1)
    bench.pulse_init_req(start)
    bench.rd.push(addr=last_addr, at=grant)
    await bench.run_to(last + 6 * frame_len + READ_LAT)
    check_init_run(bench, start, "initialization with a read in its last read slot")
    grants = [(spec, request["addr"]) for _, spec, request in bench.rd.grants]
    assert grants == [(grant, last_addr)], f"read grants {grants}, expected {(grant, last_addr)}"
    assert grant in bench.busy_cycles, f"init_busy low in the read's grant cycle {grant}"
    assert grant + 4 not in bench.busy_cycles, "the result should leave S after init_busy fell"
    responses = [response for response in bench.responses if response[0] > start]
    assert responses == [(grant + READ_LAT, data, 1, 0, 0)], \
        f"responses {responses}, expected X = {data:#x} corrected in cycle {grant + READ_LAT}"
    assert (grant + READ_LAT, "corr", last_addr, 0) in bench.reports, bench.reports[-3:]
    to_last = [write for write in bench.writes if write[1] == last_addr]
    assert to_last == [(last + 1, last_addr, bench.init_codeword)], \
        f"writes of DEPTH-1 on the pins {to_last}; only the initialization write in B+1 expected"
    late = [write for write in bench.writes if write[0] > last + 1]
    assert not late, f"writes on the pins after the last initialization write: {late}"
    queued = [event for event in bench.events("enqueue") if event[1] > start]
    assert not queued, f"the model queued a write-back: {queued}"
    assert bench.sram.words[last_addr] == bench.init_codeword, \
        f"word DEPTH-1 holds {bench.sram.words[last_addr]:#x}, not INIT_CODEWORD"
    dut._log.info("T %d, W %d, B %d: read of DEPTH-1 granted in %d, corrected X %#x in %d, "
                  "no write-back", start, first, last, grant, data, grant + READ_LAT)
    bench.finish("last read of an initialization")
