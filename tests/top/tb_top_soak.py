"""Long random soak, write-back hazard at every write slot, and scrub pause tests of nibble_scrub.

The shared top-level bench checks every output against the model in every cycle; these tests add
the memory contents, report and sweep timing that the specification states. The first test of a
simulation starts from random flop values, later ones from the previous test's state via reset."""

import random

import cocotb

from model import hsiao
from model.top_model import PHASE_SCRUB, PHASE_WRITEBACK, READ_LAT
from top.tb_top_bench import Bench

# Memory access of a slot's operation: one cycle after the slot.
PINS_DELAY = 1


class SoakBench(Bench):
    """The shared bench, keeping only the report pulses and sweep_done cycles, not every output."""

    def __init__(self, dut, seed, sram_init="codewords"):
        super().__init__(dut, seed, sram_init)
        self.keep_log = False
        self.initial_words = list(self.sram.words)
        self.reports = []               # (spec cycle, "corr" or "uncorr", address, from scrub)
        self.sweep_dones = []           # spec cycles
        self.drops = []                 # spec cycles of wb_drop

    def compare(self, got, expected, spec):
        super().compare(got, expected, spec)
        if spec is None:
            return
        if got["corr_pulse"]:
            self.reports.append((spec, "corr", got["corr_addr"], got["err_from_scrub"]))
        if got["uncorr_pulse"]:
            self.reports.append((spec, "uncorr", got["uncorr_addr"], got["err_from_scrub"]))
        if got["sweep_done"]:
            self.sweep_dones.append(spec)
        if got["wb_drop"]:
            self.drops.append(spec)

    def spec_of(self, bench_cycle):
        return bench_cycle - self.cycle0_bench

    def client_write_pins(self):
        """{spec cycle of the memory access: (address, data)} of every in-range client write."""
        pins = {}
        for bench_cycle, _, request in self.wr.grants:
            if request["addr"] < self.depth:
                pins[self.spec_of(bench_cycle) + PINS_DELAY] = (request["addr"], request["data"])
        return pins

    def memory_writes(self, addr, since_spec=0):
        """Spec cycles of every memory write to addr at or after since_spec."""
        return [self.spec_of(cyc) for cyc, write, acc_addr in self.sram.accesses
                if write and acc_addr == addr and self.spec_of(cyc) >= since_spec]

    def scrub_reads(self, since_spec=0):
        """(spec cycle of the pins, address) of every read in the cycle after a scrub slot."""
        return [(self.spec_of(cyc), addr) for cyc, write, addr in self.sram.accesses
                if not write and self.spec_of(cyc) >= since_spec
                and (self.spec_of(cyc) - PINS_DELAY) % self.frame_len == PHASE_SCRUB]

    def expected_data(self, addr, before_spec):
        """Data the word holds for the clients: the last client write whose memory access came
        before spec cycle before_spec, else the power-up word's data."""
        return self.expected_all(before_spec).get(addr, self.initial_words[addr]
                                                  & ((1 << self.data_w) - 1))

    def expected_all(self, before_spec):
        """{address: data of the last client write on the pins before spec cycle before_spec}."""
        data = {}
        for pins, (w_addr, w_data) in sorted(self.client_write_pins().items()):
            if pins < before_spec:
                data[w_addr] = w_data
        return data

    def encode(self, data):
        return hsiao.encode(data, self.data_w)


def in_range_or_beyond(bench):
    """In range; one request in eight at or above DEPTH where that exists."""
    def pick(rng):
        if bench.depth < 2 ** bench.addr_w and rng.random() < 0.125:
            return rng.randrange(bench.depth, 2 ** bench.addr_w)
        return rng.randrange(bench.depth)
    return pick


def next_scrub_pins(bench, addr, spec):
    """Spec cycle of the memory access of the first scrub read of addr at or after spec, with
    scrub_en high since reset: frame f reads address f mod DEPTH."""
    frame_len = bench.frame_len
    frame = max(0, (spec - PHASE_SCRUB - PINS_DELAY + frame_len - 1) // frame_len)
    frame += (addr - frame) % bench.depth
    return frame * frame_len + PHASE_SCRUB + PINS_DELAY


def latest_writeback_pins(bench, read_pins):
    """Latest memory write of the correction found by the read on the pins in read_pins: the
    write-back slot of the next frame, one later with the one queue entry that may be ahead."""
    frame = read_pins // bench.frame_len
    return (frame + 2) * bench.frame_len + PHASE_WRITEBACK + PINS_DELAY


@cocotb.test()
async def test_soak(dut):
    """Random client traffic and random memory upsets over two full sweeps with scrub_en high:
    every single-bit upset no client overwrote is corrected in memory by the write-back after
    the next scrub of its word, every double-bit upset still present was reported by the scrub
    and never written back, and the memory ends as the clients and the code say."""
    await soak(dut, seed=201, gap_max=7)


@cocotb.test()
async def test_soak_busy(dut):
    """The same on another seed, with the clients asking more often."""
    await soak(dut, seed=202, gap_max=3)


async def soak(dut, seed, gap_max):
    bench = SoakBench(dut, seed=seed)
    await bench.start()
    frame_len, depth, code_w = bench.frame_len, bench.depth, bench.code_w
    period = depth * frame_len
    pick = in_range_or_beyond(bench)
    bench.wr.random_traffic(pick, gap_max=gap_max)
    bench.rd.random_traffic(pick, gap_max=gap_max)
    rng = random.Random(seed * 10 + 1)

    # One upset per word, at distinct words, at random cycles over both sweeps, but early enough
    # that the next scrub of the word and its write-back fall inside the run; flips land at the
    # start of their cycle, before that cycle's access.
    end = 2 * period + 16 * frame_len
    num_upsets = max(64, depth // 6)
    upsets = []
    for addr in rng.sample(range(depth), num_upsets):
        spec = rng.randrange(8, 2 * period)
        while (latest_writeback_pins(bench, next_scrub_pins(bench, addr, spec))
               > end - 8 * frame_len):
            spec = rng.randrange(8, 2 * period)
        bits = rng.sample(range(code_w), 2 if rng.random() < 0.2 else 1)
        bench.sram.flip_at(bench.spec_to_bench(spec), addr, bits)
        upsets.append({"addr": addr, "spec": spec, "bits": sorted(bits)})
    singles = [upset for upset in upsets if len(upset["bits"]) == 1]
    doubles = [upset for upset in upsets if len(upset["bits"]) == 2]
    assert any(upset["bits"][0] >= bench.data_w for upset in singles), "no check-bit upset drawn"
    assert any(upset["bits"][0] < bench.data_w for upset in singles), "no data-bit upset drawn"

    await bench.run(end - bench.spec_cycle)
    await bench.drain()
    last_spec = bench.spec_cycle

    client_pins = bench.client_write_pins()
    writes_by_addr = {}
    for pins, (addr, _) in client_pins.items():
        writes_by_addr.setdefault(addr, []).append(pins)
    drop_addrs = {event[2] for event in bench.events("drop")}
    counts = {"corrected": 0, "by scrub": 0, "by client read": 0, "written back": 0,
              "overwritten": 0, "dropped": 0, "uncorrectable reported": 0,
              "double overwritten": 0, "double still present": 0}
    for upset in upsets:
        addr, spec = upset["addr"], upset["spec"]
        client_after = sorted(pins for pins in writes_by_addr.get(addr, []) if pins >= spec)
        all_after = bench.memory_writes(addr, spec)
        writebacks = [pins for pins in all_after if pins not in client_after]
        reports = [entry for entry in bench.reports if entry[2] == addr and entry[0] > spec]
        scrub_pins = next_scrub_pins(bench, addr, spec)
        first_client = client_after[0] if client_after else None
        if len(upset["bits"]) == 1:
            deadline = latest_writeback_pins(bench, scrub_pins)
            if addr in drop_addrs:
                counts["dropped"] += 1
                deadline = latest_writeback_pins(bench, scrub_pins + period)
            assert deadline <= last_spec, f"upset at {addr:#x}: deadline {deadline} after the run"
            overwritten = first_client is not None and (not writebacks
                                                        or first_client < writebacks[0])
            if overwritten:
                counts["overwritten"] += 1
            else:
                # Corrected by the scrub or a client read, written back by the deadline.
                assert writebacks and writebacks[0] <= deadline, \
                    (f"single-bit upset {upset}: write-backs {writebacks}, client writes "
                     f"{client_after}, none by cycle {deadline}")
                corr = [entry for entry in reports
                        if entry[1] == "corr" and entry[0] <= writebacks[0]]
                assert corr, f"single-bit upset {upset} written back without a corr report"
                counts["corrected"] += 1
                counts["by scrub" if corr[0][3] else "by client read"] += 1
                counts["written back"] += 1
            assert not [entry for entry in reports if entry[1] == "uncorr"], \
                f"single-bit upset {upset} reported uncorrectable"
        else:
            assert not writebacks, f"double-bit upset {upset} written back at {writebacks}"
            if first_client is None or first_client > scrub_pins:
                report_spec = scrub_pins - PINS_DELAY + READ_LAT
                assert (report_spec, "uncorr", addr, 1) in bench.reports, \
                    f"double-bit upset {upset}: no scrub uncorr report in cycle {report_spec}"
                counts["uncorrectable reported"] += 1
            if first_client is None:
                word = bench.encode(bench.expected_data(addr, last_spec + 1))
                for bit in upset["bits"]:
                    word ^= 1 << bit
                assert bench.sram.words[addr] == word, f"double-bit upset {upset} changed"
                counts["double still present"] += 1
            else:
                counts["double overwritten"] += 1
            assert not [entry for entry in reports if entry[1] == "corr"], \
                f"double-bit upset {upset} reported corrected"

    # Whole memory: every word is the code of its data, but for the double errors left in it.
    present = {upset["addr"]: upset["bits"] for upset in doubles
               if not [pins for pins in writes_by_addr.get(upset["addr"], [])
                       if pins >= upset["spec"]]}
    mismatches = []
    written = bench.expected_all(last_spec + 1)
    for addr in range(depth):
        word = bench.encode(written.get(addr, bench.initial_words[addr]
                                        & ((1 << bench.data_w) - 1)))
        for bit in present.get(addr, []):
            word ^= 1 << bit
        if bench.sram.words[addr] != word:
            mismatches.append(addr)
    assert not mismatches, f"{len(mismatches)} words differ, first {mismatches[:8]}"
    assert len(bench.sweep_dones) == 2, f"sweep_done in cycles {bench.sweep_dones}"

    dut._log.info("soak seed %d: %d cycles, %d client writes, %d client reads, %d upsets injected "
                  "(%d single: %d in data, %d in check bits; %d double)",
                  seed, last_spec, len(bench.wr.grants), len(bench.rd.grants), len(upsets),
                  len(singles), sum(1 for upset in singles if upset["bits"][0] < bench.data_w),
                  sum(1 for upset in singles if upset["bits"][0] >= bench.data_w), len(doubles))
    dut._log.info("soak seed %d: %s", seed,
                  ", ".join(f"{name} {value}" for name, value in counts.items()))
    assert counts["corrected"] > 0 and counts["uncorrectable reported"] > 0
    assert counts["by scrub"] > 0 and counts["by client read"] > 0 and counts["overwritten"] > 0
    assert any(upset["spec"] >= period for upset in upsets), "no upset in the second sweep"
    bench.finish(f"soak seed {seed}")


# ------------------------------------------------------------------ hazard at every write slot

def raise_cycle(rng, slot, frame_len):
    """A random cycle in (slot - FRAME_LEN, slot] to raise a request for the slot at slot."""
    return slot - rng.randrange(frame_len)


async def hazard_case(bench, source, ahead, slot_index, rng, far):
    """One single-bit error at address target found by a read of kind source in frame f, with
    ahead older entries queued before it, and a client write to target granted in the write slot
    of frame f + slot_index. Returns (cancelled, writes, expected writes)."""
    frame_len, depth = bench.frame_len, bench.depth
    frame = bench.spec_cycle // frame_len + 8
    since = bench.spec_cycle
    data_w, code_w = bench.data_w, bench.code_w
    flip_spec = frame * frame_len + 2    # after a write in frame f, before either read of it
    others = []
    if source == "scrub":
        target = frame % depth
        read_pins = frame * frame_len + PHASE_SCRUB + PINS_DELAY
        if ahead:
            # A client correction in the same frame enters the queue first.
            older = far + frame % 64
            bench.sram.flip_now(older, [rng.randrange(code_w)])
            bench.rd.push(addr=older, at=raise_cycle(rng, frame * frame_len + 1, frame_len))
            others.append((older, (frame + 1) * frame_len + PHASE_WRITEBACK + PINS_DELAY))
    else:
        target = far + 100 + frame % 64
        read_pins = frame * frame_len + 1 + PINS_DELAY
        if ahead:
            # Two corrections of the frame before: one issues in frame f's write-back slot, the
            # other waits ahead of this one.
            prev = frame - 1
            older = far + 200 + frame % 64
            bench.sram.flip_now(prev % depth, [rng.randrange(code_w)])
            bench.sram.flip_now(older, [rng.randrange(code_w)])
            bench.rd.push(addr=older, at=raise_cycle(rng, prev * frame_len + 1, frame_len))
            others.append((older, frame * frame_len + PHASE_WRITEBACK + PINS_DELAY))
            others.append((prev % depth, (frame + 1) * frame_len + PHASE_WRITEBACK + PINS_DELAY))
        bench.rd.push(addr=target, at=raise_cycle(rng, frame * frame_len + 1, frame_len))
    bit = rng.randrange(code_w)
    bench.sram.flip_at(bench.spec_to_bench(flip_spec), target, [bit])
    write_slot = (frame + slot_index) * frame_len
    write_pins = write_slot + PINS_DELAY
    new_data = rng.getrandbits(data_w)
    bench.wr.push(addr=target, data=new_data, at=raise_cycle(rng, write_slot, frame_len))
    wb_pins = (frame + 1 + ahead) * frame_len + PHASE_WRITEBACK + PINS_DELAY
    cancelled = read_pins < write_pins < wb_pins
    expected = sorted([write_pins] + ([] if cancelled else [wb_pins]))
    await bench.run(max(wb_pins, write_pins) + 2 * frame_len - bench.spec_cycle)

    writes = bench.memory_writes(target, since)
    label = (f"{source} read, {ahead} ahead, write slot of frame f+{slot_index}, bit {bit}: "
             f"read on the pins in {read_pins}, client write {write_pins}, write-back {wb_pins}")
    assert writes == expected, f"{label}: memory writes {writes}, expected {expected}"
    assert bench.sram.words[target] == bench.encode(new_data), f"{label}: memory not clean"
    report_spec = read_pins - PINS_DELAY + READ_LAT
    assert (report_spec, "corr", target, int(source == "scrub")) in bench.reports, \
        f"{label}: no corr report in cycle {report_spec}"
    for addr, pins in others:
        assert bench.memory_writes(addr, since) == [pins], \
            f"{label}: older entry {addr:#x} written {bench.memory_writes(addr, since)}, not {pins}"
    return cancelled


@cocotb.test()
async def test_hazard_every_write_slot(dut):
    """A client write to the word of a pending single-bit correction, granted in every write slot
    from the read's frame to the one after the write-back, found by the scrub and by a client
    read, with the queue empty and with an older entry ahead: the write-back is cancelled exactly
    when the write's memory access falls between the read's and the write-back's."""
    bench = SoakBench(dut, seed=211)
    await bench.start()
    rng = random.Random(2111)
    far = bench.depth - 400
    outcomes = {}
    for source in ("scrub", "client"):
        for ahead in (0, 1):
            for slot_index in range(0, 3 + ahead):
                cancelled = await hazard_case(bench, source, ahead, slot_index, rng, far)
                outcomes[(source, ahead, slot_index)] = cancelled
    for (source, ahead, slot_index), cancelled in sorted(outcomes.items()):
        dut._log.info("hazard: %s read, %d ahead, write in frame f+%d: write-back %s",
                      source, ahead, slot_index, "cancelled" if cancelled else "written")
    # Every position on both sides of the window was exercised.
    for source in ("scrub", "client"):
        for ahead in (0, 1):
            row = [outcomes[(source, ahead, index)] for index in range(3 + ahead)]
            assert row == [False] + [True] * (1 + ahead) + [False], (source, ahead, row)
    await bench.drain()
    bench.finish("hazard at every write slot")


# ------------------------------------------------------------------ scrub pause

@cocotb.test()
async def test_scrub_pause(dut):
    """scrub_en low with write-backs pending and one found during the pause: the queue drains,
    no scrub read issues and the pointer holds; after resuming the sweep goes on from the next
    address, and sweep_done comes DEPTH scrub-enabled frames after the previous one."""
    bench = SoakBench(dut, seed=221)
    await bench.start()
    frame_len, depth = bench.frame_len, bench.depth
    rng = random.Random(2211)
    low_traffic = lambda rng: rng.randrange(depth // 2, depth - 16)  # noqa: E731
    bench.wr.random_traffic(low_traffic, gap_max=24)
    bench.rd.random_traffic(low_traffic, gap_max=24)

    # Spec cycles with scrub_en low: two pauses, starting and ending at random phases.
    first_frame = depth + depth // 8 + rng.randrange(16)
    pause1 = (first_frame * frame_len + PHASE_SCRUB + 1,
              (first_frame + 37) * frame_len + rng.randrange(frame_len))
    start2 = pause1[1] + 200 * frame_len + rng.randrange(frame_len)
    pause2 = (start2, start2 + 11 * frame_len + rng.randrange(frame_len))
    pauses = (pause1, pause2)

    def scrub_en_at(spec):
        return int(not any(low <= spec < high for low, high in pauses))

    for low, high in pauses:
        bench.at(bench.spec_to_bench(low), lambda hooked: setattr(hooked, "scrub_en", 0))
        bench.at(bench.spec_to_bench(high), lambda hooked: setattr(hooked, "scrub_en", 1))

    # Two corrections pending when the first pause starts (a client read and the scrub read of
    # frame first_frame), and one found by a client read during the pause.
    target = first_frame % depth
    client_addr = 7
    pause_addr = 9
    bench.sram.flip_at(bench.spec_to_bench(first_frame * frame_len), target, [bench.data_w + 2])
    bench.sram.flip_at(bench.spec_to_bench(first_frame * frame_len), client_addr, [3])
    bench.rd.push(addr=client_addr, at=first_frame * frame_len + 1)
    pause_read_frame = first_frame + 10
    bench.sram.flip_at(bench.spec_to_bench(pause_read_frame * frame_len), pause_addr,
                       [bench.data_w - 1])
    bench.rd.push(addr=pause_addr, at=pause_read_frame * frame_len + 1)

    # Independent expectation: scrub slots with scrub_en high read the pointer in order.
    enabled_slots = [spec for spec in range(0, pause2[1] + depth * frame_len + 8 * frame_len)
                     if spec % frame_len == PHASE_SCRUB and scrub_en_at(spec)]
    expected_dones = [enabled_slots[sweep * depth - 1] + READ_LAT for sweep in (1, 2)]
    end = expected_dones[1] + 4 * frame_len
    await bench.run(end - bench.spec_cycle)
    await bench.drain()

    # The queue drained while paused, in the specified slots.
    wb = lambda frame: frame * frame_len + PHASE_WRITEBACK + PINS_DELAY  # noqa: E731
    assert bench.memory_writes(client_addr, pause1[0] - 4 * frame_len)[:1] == [wb(first_frame + 1)]
    assert bench.memory_writes(target, pause1[0] - 4 * frame_len)[:1] == [wb(first_frame + 2)]
    assert bench.memory_writes(pause_addr, pause1[0])[:1] == [wb(pause_read_frame + 1)]
    for addr in (client_addr, target, pause_addr):
        clean = bench.encode(bench.expected_data(addr, bench.spec_cycle))
        assert bench.sram.words[addr] == clean, f"word {addr:#x} not corrected"
    for frame in (first_frame + 1, first_frame + 2, pause_read_frame + 1):
        assert pause1[0] <= wb(frame) - PINS_DELAY < pause1[1], \
            f"write-back slot of frame {frame} is not inside the pause {pause1}"

    # No scrub read while paused; the sweep resumes at the address after the last one read.
    reads = bench.scrub_reads(since_spec=0)
    for low, high in pauses:
        inside = [read for read in reads if low <= read[0] - PINS_DELAY < high]
        assert not inside, f"scrub reads while scrub_en was low: {inside[:4]}"
        before = [read for read in reads if read[0] - PINS_DELAY < low][-1]
        after = [read for read in reads if read[0] - PINS_DELAY >= high][0]
        assert after[1] == (before[1] + 1) % depth, \
            f"pointer moved across the pause: {before} then {after}"
    addresses = [addr for _, addr in reads]
    assert all(nxt == (cur + 1) % depth for cur, nxt in zip(addresses, addresses[1:])), \
        "the sweep skipped or repeated an address"
    assert [spec for spec, _ in reads] == [slot + PINS_DELAY for slot in enabled_slots
                                           if slot + PINS_DELAY <= bench.spec_cycle]

    paused_frames = sum(1 for spec in range(expected_dones[0], expected_dones[1])
                        if spec % frame_len == PHASE_SCRUB and not scrub_en_at(spec))
    dut._log.info("scrub pause: sweep_done in cycles %s (expected %s), %d paused scrub slots, "
                  "gap %d = %d x %d + %d x %d", bench.sweep_dones, expected_dones, paused_frames,
                  bench.sweep_dones[1] - bench.sweep_dones[0] if len(bench.sweep_dones) > 1
                  else -1, depth, frame_len, paused_frames, frame_len)
    assert bench.sweep_dones == expected_dones, \
        f"sweep_done in {bench.sweep_dones}, expected {expected_dones}"
    assert expected_dones[1] - expected_dones[0] == (depth + paused_frames) * frame_len
    bench.finish("scrub pause")
