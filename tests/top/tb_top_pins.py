"""Memory address pins of nibble_scrub at the top level: mem_addr is 0 in every cycle after a slot
that issues nothing, and the stage-M token all zero after one that issues no read, whatever the
idle source drives; and when rst_n falls in mid-cycle with a write on the pins (a client write, a
write-back of a scrub correction, an initialization write), mem_en and mem_we fall at once while
mem_addr and mem_wdata hold until the next rising edge, from which mem_addr is 0.

The shared bench compares every output, mem_addr in every cycle, with the model; these tests add
the instants inside a cycle and the specification's statements about each case."""

import cocotb
from cocotb.triggers import Timer
from cocotb.utils import get_sim_time

from model import hsiao
from model.top_model import PHASE_READ, PHASE_SCRUB, PHASE_WRITE, PHASE_WRITEBACK
from top.tb_top import scrub_issue_cycle, writeback_cycle
from top.tb_top_bench import CLOCK_PERIOD_NS, Bench

SLOT_NAMES = {PHASE_WRITE: "write", PHASE_READ: "read", PHASE_SCRUB: "scrub",
              PHASE_WRITEBACK: "write-back"}

PINS = ("mem_en", "mem_we", "mem_addr", "mem_wdata")
TOKEN_M = "u_mem_port.memp_pipe_token_m"
PERIOD_PS = CLOCK_PERIOD_NS * 1000
# What the idle clients drive on their address lines: nonzero, in range in every build.
IDLE_WR_ADDR = 0x2A5
IDLE_RD_ADDR = 0x5A3


def pins(dut):
    return {name: int(getattr(dut, name).value) for name in PINS}


class MidCycleReset:
    """rst_n falls delay_ps after the rising edge that starts bench cycle `cycle`, in which the
    write of codeword to addr is on the pins. Records the pins just before the fall, 1 ps after
    it, 1 ps before the next rising edge and 1 ps after that edge."""

    def __init__(self, bench, cycle, delay_ps, addr, codeword, label):
        assert 0 < delay_ps < PERIOD_PS // 2, "the fall must come before the bench's sample"
        self.bench = bench
        self.delay_ps = delay_ps
        self.addr = addr
        self.codeword = codeword
        self.label = label
        self.seen = {}
        bench.during(cycle, self.fall)
        bench.during(cycle + 1, self.after_edge)

    async def fall(self, bench):
        # Actions run at the edge, once the cycle's inputs are driven.
        edge_ps = get_sim_time("ps")
        await Timer(self.delay_ps, "ps")
        self.seen["before the fall"] = pins(bench.dut)
        bench.in_handles["rst_n"].value = 0
        bench.rst_n = 0
        await Timer(1, "ps")
        self.seen["1 ps after the fall"] = pins(bench.dut)
        cocotb.start_soon(self.before_edge(edge_ps + PERIOD_PS - 1))

    async def before_edge(self, when_ps):
        await Timer(when_ps - get_sim_time("ps"), "ps")
        self.seen["1 ps before the next edge"] = pins(self.bench.dut)

    async def after_edge(self, bench):
        await Timer(1, "ps")
        self.seen["1 ps after the next edge"] = pins(bench.dut)

    def check(self):
        held = {"mem_addr": self.addr, "mem_wdata": self.codeword}
        want = {
            "before the fall": dict(held, mem_en=1, mem_we=1),
            "1 ps after the fall": dict(held, mem_en=0, mem_we=0),
            "1 ps before the next edge": dict(held, mem_en=0, mem_we=0),
            "1 ps after the next edge": {"mem_en": 0, "mem_we": 0, "mem_addr": 0,
                                         "mem_wdata": self.codeword},
        }
        assert list(self.seen) == list(want), f"{self.label}: instants seen {list(self.seen)}"
        for instant, expected in want.items():
            got = self.seen[instant]
            assert got == expected, \
                f"{self.label}, rst_n falling {self.delay_ps} ps after the edge: {instant}, " \
                f"pins {fmt(got)}, expected {fmt(expected)}"
        self.bench.dut._log.info("%s: rst_n fell %d ps into the cycle; address %#x and codeword "
                                 "held to the next edge, address 0 after it", self.label,
                                 self.delay_ps, self.addr)


def fmt(values):
    return {name: hex(value) for name, value in values.items()}


async def reset_during_write(bench, pins_spec, delay_ps, addr, codeword, label):
    """Reset falling in mid-cycle in spec cycle pins_spec, which must carry the write of codeword
    to addr; two more reset cycles, then the release. Checks the pins at each instant and that
    no memory access was made from the cut cycle to the release."""
    cycle = bench.spec_to_bench(pins_spec)
    probe = MidCycleReset(bench, cycle, delay_ps, addr, codeword, label)
    before = []
    bench.at(cycle, lambda hooked: before.extend(hooked.sram.words))
    await bench.run(cycle + 3 - bench.bench_cycle)
    probe.check()
    accesses = [access for access in bench.sram.accesses if access[0] >= cycle]
    assert not accesses, f"{label}: memory accesses from the cut cycle on: {accesses}"
    # The bench's SRAM, which samples the pins at the falling edge, took the cut write as not
    # written at all, one of the outcomes the specification allows; nothing else changed.
    assert len(before) == bench.depth and bench.sram.words == before, \
        f"{label}: the memory changed from the cut cycle on"
    bench.rst_n = 1
    await bench.run(2)
    assert bench.spec_cycle == 0


class PinsBench(Bench):
    """The shared bench, recording per cycle the inputs, the pins, the model's sweep pointer and
    the design's stage-M token for the idle-slot checks."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.rows = []                  # (spec, inputs, pins, pointer after the cycle, token)

    def compare(self, got, expected, spec):
        super().compare(got, expected, spec)
        inputs = {name: int(self.in_handles[name].value) for name in (
            "rst_n", "wr_req", "wr_addr", "rd_req", "rd_addr", "scrub_en", "init_req")}
        token = int(self.handle(TOKEN_M).value)
        self.rows.append((spec, inputs, {name: got[name] for name in PINS}, self.model.ptr, token))

    def next_write_slot(self, spec):
        return spec + (PHASE_WRITE - spec) % self.frame_len

    async def reset_during_write(self, pins_spec, delay_ps, addr, codeword, label):
        await reset_during_write(self, pins_spec, delay_ps, addr, codeword, label)


@cocotb.test()
async def test_reset_mid_cycle_holds_address(dut):
    """rst_n falls between two clock edges while a client write, the write-back of a scrub
    correction and an initialization write are on the memory pins, each at its own point in the
    cycle: mem_en and mem_we fall at once, mem_addr and mem_wdata keep the write's address and
    codeword until the next rising edge, and from that edge, in reset, mem_addr is 0 while
    mem_wdata holds. The bench compares every output with the model in every cycle around."""
    bench = PinsBench(dut, seed=611)
    await bench.start()
    frame_len, depth, data_w = bench.frame_len, bench.depth, bench.data_w
    delays = (1_000, 5_000, 9_900) if frame_len == 4 else (9_900, 1_000, 5_000)

    # A client write: granted in a write slot G, on the pins in G+1.
    addr = depth - 7
    data = bench.rng.getrandbits(data_w)
    grant = bench.next_write_slot(bench.spec_cycle + 3)
    bench.wr.push(addr=addr, data=data, at=grant)
    await bench.reset_during_write(grant + 1, delays[0], addr, hsiao.encode(data, data_w),
                                   "client write")

    # The write-back of a correction that the sweep finds: the word's good codeword, on the
    # pins in the cycle after the write-back slot of the next frame.
    target = (bench.spec_cycle // frame_len + 12) % depth
    good = bench.sram.words[target]
    bench.sram.flip_now(target, [bench.rng.randrange(bench.code_w)])
    issue = scrub_issue_cycle(bench, target)
    pins_spec = writeback_cycle(issue, frame_len)
    await bench.reset_during_write(pins_spec, delays[1], target, good, "scrub write-back")

    # An initialization write of address 37: init_req in cycle 2, first write-back slot W after
    # it, the write of address n on the pins in W + n * FRAME_LEN + 1.
    start = 2
    bench.at(bench.spec_to_bench(start), lambda hooked: setattr(hooked, "init_req", 1))
    bench.at(bench.spec_to_bench(start + 1), lambda hooked: setattr(hooked, "init_req", 0))
    first = start + (PHASE_WRITEBACK - start) % frame_len
    first = first if first > start else first + frame_len
    index = 37
    init_codeword = hsiao.encode(bench.params["INIT_DATA"], data_w)
    await bench.reset_during_write(first + index * frame_len + 1, delays[2], index,
                                   init_codeword, "initialization write")

    # After the releases, everything as the model says: a read of each address.
    for read_addr in (addr, target, index):
        bench.rd.push(addr=read_addr)
    await bench.drain()
    bench.finish("reset in mid-cycle with a write on the pins")


def token_fields(token, addr_w):
    """(valid, src_scrub, addr_err, wb_ok, addr) of a stage-M token, packed from the valid bit
    down, as the specification's token table lists the fields."""
    return ((token >> (addr_w + 3)) & 1, (token >> (addr_w + 2)) & 1, (token >> (addr_w + 1)) & 1,
            (token >> addr_w) & 1, token & ((1 << addr_w) - 1))


@cocotb.test()
async def test_idle_slot_address_zero(dut):
    """Slots that issue nothing while their source drives a nonzero address: a write slot with
    wr_req low and wr_addr 0x2a5, a read slot with rd_req low and rd_addr 0x5a3, a scrub slot
    with scrub_en low and the sweep pointer away from 0, and (where the build has them) write and
    read requests at or above DEPTH. In the next cycle mem_en is low and mem_addr is 0, and the
    stage-M token is all zero but for the out-of-range read, whose token is valid with its
    address error; in-range requests mixed in issue as usual."""
    bench = PinsBench(dut, seed=621)
    await bench.start()
    frame_len, depth, addr_w = bench.frame_len, bench.depth, bench.addr_w
    bench.wr.idle_values = {"addr": IDLE_WR_ADDR}
    bench.rd.idle_values = {"addr": IDLE_RD_ADDR}
    first_row = len(bench.rows)
    # The sweep moves the pointer off 0, then pauses with it there; then out-of-range requests
    # (where they exist) and in-range ones, with the sweep on and off.
    await bench.run(12 * frame_len)
    bench.scrub_en = 0
    await bench.run(12 * frame_len)
    oor = depth < 2 ** addr_w
    for index in range(6):
        if oor:
            bench.wr.push(addr=depth + index, data=bench.rng.getrandbits(bench.data_w))
            bench.rd.push(addr=2 ** addr_w - 1 - index)
        bench.wr.push(addr=(IDLE_WR_ADDR + 1 + index) % depth,
                      data=bench.rng.getrandbits(bench.data_w))
        bench.rd.push(addr=(IDLE_RD_ADDR + 1 + index) % depth)
    await bench.run_until(lambda: not bench.wr.busy() and not bench.rd.busy(), 200)
    bench.scrub_en = 1
    await bench.drain()

    counts = {"write idle": 0, "read idle": 0, "scrub paused": 0, "write oor": 0, "read oor": 0}
    rows = bench.rows[first_row:]
    for (spec, inputs, _, ptr, _), (next_spec, _, nxt, _, token) in zip(rows, rows[1:]):
        if spec is None or next_spec != spec + 1:
            continue
        phase = spec % frame_len
        where = f"spec cycle {next_spec}, after the {SLOT_NAMES.get(phase, 'idle')} slot"
        if phase == PHASE_WRITE and (not inputs["wr_req"] or inputs["wr_addr"] >= depth):
            kind = "write oor" if inputs["wr_req"] else "write idle"
            if kind == "write idle":
                assert inputs["wr_addr"] == IDLE_WR_ADDR, f"{where}: idle wr_addr not driven"
        elif phase == PHASE_READ and (not inputs["rd_req"] or inputs["rd_addr"] >= depth):
            kind = "read oor" if inputs["rd_req"] else "read idle"
            if kind == "read idle":
                assert inputs["rd_addr"] == IDLE_RD_ADDR, f"{where}: idle rd_addr not driven"
        elif phase == PHASE_SCRUB and not inputs["scrub_en"] and ptr != 0:
            kind = "scrub paused"
        else:
            continue
        assert nxt["mem_en"] == 0 and nxt["mem_addr"] == 0, \
            f"{where} ({kind}): mem_en {nxt['mem_en']}, mem_addr {nxt['mem_addr']:#x}, " \
            f"expected mem_en 0 and mem_addr 0"
        if kind == "read oor":
            want = (1, 0, 1, 1, inputs["rd_addr"])
            assert token_fields(token, addr_w) == want, \
                f"{where} ({kind}): stage-M token {token_fields(token, addr_w)}, expected {want}"
        elif kind in ("read idle", "scrub paused"):
            assert token == 0, f"{where} ({kind}): stage-M token {token:#x}, expected all zero"
        counts[kind] += 1
    dut._log.info("idle slots checked: %s", counts)
    assert counts["write idle"] > 20 and counts["read idle"] > 20 and counts["scrub paused"] >= 10
    if oor:
        assert counts["write oor"] == 6 and counts["read oor"] == 6, counts
    bench.finish("idle slots")
