"""Protocol violations at the top of nibble_scrub: a request dropped, or its address changed,
before its grant. With the checkers bound the top checker's assertion must abort the run at the
edge after the violation; built without them the same stimulus runs on, and the model, the SRAM
accesses and the grants show that a dropped request was ignored."""

import cocotb

from model.top_model import PHASE_READ, PHASE_WRITE, READ_LAT
from top.tb_top_bench import Bench

# Logged once the cycles of the violating request have been checked, before the abort.
NO_GRANT_LOG = "{name}: no {gnt} in spec cycles {cycles}"


async def violating_request(dut, kind, change_addr=False):
    """Raise a request in the cycle after its slot and drop it (or change its address) two cycles
    later, before the next slot of its kind. Checks, cycle by cycle, that the request was driven
    as intended and that the design gave no grant in those cycles; returns the bench."""
    bench = Bench(dut, seed=91 if kind == "write" else 92)
    await bench.start()
    await bench.run(8)
    client, slot, prefix = ((bench.wr, PHASE_WRITE, "wr") if kind == "write"
                            else (bench.rd, PHASE_READ, "rd"))
    req, gnt = getattr(dut, f"{prefix}_req"), getattr(dut, f"{prefix}_gnt")
    addr = bench.depth - 5              # far from the sweep during the run
    while bench.phase_of(bench.spec_cycle + 1) != slot + 1:
        await bench.one_cycle()
    if kind == "write":
        client.push(addr=addr, data=0x1234, drop_after=None if change_addr else 2)
    else:
        client.push(addr=addr, drop_after=None if change_addr else 2)
    # The checker fires at the edge that ends the first cycle breaking the rule: the dropped
    # request's first low cycle, or the changed address's first cycle. Those are checked here.
    wanted_req = [1, 1] if change_addr else [1, 1, 0]
    seen = []
    for index in range(len(wanted_req)):
        await bench.one_cycle()
        seen.append((bench.spec_cycle, int(req.value), int(gnt.value)))
        if change_addr and index == 0:
            client.current["addr"] = addr - 1
    first = seen[0][0]
    if change_addr:
        assert int(getattr(dut, f"{prefix}_addr").value) == addr - 1, "address did not change"
    assert [bench.phase_of(cycle) for cycle, _, _ in seen] == \
        [(slot + 1 + index) % bench.frame_len for index in range(len(wanted_req))]
    assert [level for _, level, _ in seen] == wanted_req, f"{prefix}_req driven as {seen}"
    assert [grant for _, _, grant in seen] == [0] * len(wanted_req), f"{prefix}_gnt in {seen}"
    name = f"changed {kind} address" if change_addr else f"dropped {kind} request"
    dut._log.info(NO_GRANT_LOG.format(name=name, gnt=f"{prefix}_gnt",
                                      cycles=[cycle for cycle, _, _ in seen]))
    bench.first_bench = bench.spec_to_bench(first)
    bench.addr = addr
    await bench.run(4 * bench.frame_len + READ_LAT)
    return bench


@cocotb.test()
async def test_dropped_write(dut):
    """A write request dropped before the write slot: never granted, nothing written."""
    bench = await violating_request(dut, "write")
    assert not bench.wr.grants, "the dropped write was granted"
    writes = bench.mem_writes(since=bench.first_bench)
    assert not writes, f"memory written after the dropped request: {writes}"
    assert not bench.pulses("wr_addr_err", bench.first_bench)


@cocotb.test()
async def test_dropped_read(dut):
    """A read request dropped before the read slot: never granted, no memory read of its word,
    no read response."""
    bench = await violating_request(dut, "read")
    assert not bench.rd.grants, "the dropped read was granted"
    reads = [acc for acc in bench.sram.accesses
             if acc[0] >= bench.first_bench and acc[2] == bench.addr]
    assert not reads, f"memory read for the dropped request: {reads}"
    assert not bench.responses(bench.first_bench), "a read response for the dropped request"


@cocotb.test()
async def test_changed_read_address(dut):
    """A held read request whose address changes before the read slot. Without the checker the
    model and the design agree on every output in every cycle, whatever the grant reads."""
    bench = await violating_request(dut, "read", change_addr=True)
    await bench.drain()
    bench.finish("changed read address")
