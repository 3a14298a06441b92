"""Gate-level tests of nibble_scrub's routed netlist in Icarus with the sky130hd cell models.

From unknown values through reset: every control output must be known once reset has cleared it,
mem_addr (a register without reset) from the first clock edge on, where it is 0. Then one
top-level test against the reference model: writes, reads, a single and a double error, a scrub
write-back."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from bench_util import Resolved, unknown_outputs
from model import hsiao
from model.top_model import OUTPUTS, READ_LAT, TopModel
from top.tb_top_bench import Bench, params, start_clock

# Registers the specification leaves without reset: read data and write data hold whatever they
# last loaded, so they may be unknown until the first read or write.
DATA_OUTPUTS = ("rd_data", "mem_wdata")
RESET_CYCLES = 3
RUN_CYCLES = 64
CONTROL_OUTPUTS = tuple(name for name in OUTPUTS if name not in DATA_OUTPUTS)


def unknown_controls(dut):
    return unknown_outputs(dut, CONTROL_OUTPUTS)


def reset_model():
    prm = params()
    return TopModel(prm["DATA_W"], prm["DEPTH"], prm["ADDR_W"], prm["FRAME_LEN"], prm["TMR_CTRL"],
                    init_data=prm["INIT_DATA"], count_w=prm["COUNT_W"])


@cocotb.test()
async def gate_reset_from_x(dut):
    """Every flop starts unknown; rst_n low with every other input known, then released with the
    clients idle. Before the first clock edge every control output that reset clears is known
    (mem_addr, whose register has no reset, may not be); from the first edge in reset on every
    control output is known and mem_addr is 0, and so in every cycle after the release."""
    assert unknown_controls(dut), "outputs were already known before reset: nothing started from X"
    model = reset_model()
    # The model's outputs before the first edge: None for what the specification leaves unknown.
    unreset = {name for name, value in model.power_up_outputs().items() if value is None}
    assert "mem_addr" in unreset, "the model should leave mem_addr unknown before the first edge"
    for name in ("wr_req", "rd_req", "wr_addr", "wr_data", "wr_inject", "rd_addr", "mem_rdata"):
        getattr(dut, name).value = 0
    for name in ("init_req", "count_clr"):
        if hasattr(dut, name):
            getattr(dut, name).value = 0
    dut.scrub_en.value = 1
    # A clock held low until it starts, so that its first edge is a real 0-to-1 one: the cell
    # models' flops do not load on a clock leaving X.
    dut.clk.value = 0
    dut.rst_n.value = 0
    await Timer(5, "ns")
    # The asynchronous reset alone, before any clock edge.
    unknown = unknown_outputs(dut, [name for name in CONTROL_OUTPUTS if name not in unreset])
    assert not unknown, f"before the first clock edge, in reset: control outputs unknown: {unknown}"
    rises = []

    async def count_rises():
        while True:
            await RisingEdge(dut.clk)
            rises.append(1)

    watcher = cocotb.start_soon(count_rises())
    await start_clock(dut)
    for cycle in range(RESET_CYCLES):
        await FallingEdge(dut.clk)
        unknown = unknown_controls(dut)
        assert not unknown, f"reset cycle {cycle}: control outputs unknown: {unknown}"
        # From the first edge in reset the address register holds 0: nothing issues in reset.
        expected = model.cycle(rst_n=0)
        assert int(dut.mem_addr.value) == expected["mem_addr"] == 0, \
            f"reset cycle {cycle} ({len(rises)} rising edges so far): mem_addr " \
            f"{int(dut.mem_addr.value):#x}, expected 0"
    assert rises, "no rising clock edge in reset"
    watcher.cancel()
    dut.rst_n.value = 1
    for cycle in range(RUN_CYCLES):
        await FallingEdge(dut.clk)
        unknown = unknown_controls(dut)
        assert not unknown, f"cycle {cycle} after reset: control outputs unknown: {unknown}"
    dut._log.info("gate reset from X: %d control outputs known through %d reset cycles and %d "
                  "cycles after", len(OUTPUTS) - len(DATA_OUTPUTS), RESET_CYCLES, RUN_CYCLES)


@cocotb.test()
async def gate_write_read_errors_scrub(dut):
    """Against the model in every cycle: words written and read back, a single-bit error
    corrected and written back, a double-bit error flagged and never written back, and a
    single-bit error found by the sweep and written back."""
    bench = Bench(dut, seed=5)
    bench.out_handles = {name: Resolved(handle) for name, handle in bench.out_handles.items()}
    await bench.start()
    words = {3: 0x1234_5678, 4: 0xDEAD_BEEF, 5: 0x0F0F_F0F0}
    for addr, data in words.items():
        bench.wr.push(addr=addr, data=data)
    await bench.run_until(lambda: not bench.wr.busy(), 100)
    for addr in words:
        bench.rd.push(addr=addr)
    await bench.drain()
    assert [response[1:] for response in bench.responses()] == \
        [(data, 0, 0, 0) for data in words.values()]

    # Single error in word 4: corrected on read and written back with the stored codeword.
    bench.sram.flip_now(4, [7])
    since = bench.bench_cycle
    bench.rd.push(addr=4)
    await bench.drain()
    assert bench.responses(since)[0][1:] == (words[4], 1, 0, 0)
    assert bench.mem_writes(addr=4, since=since), "the corrected word was not written back"
    assert bench.sram.words[4] == hsiao.encode(words[4], bench.data_w)

    # Double error in word 5: flagged, raw bits returned, never written back.
    bench.sram.flip_now(5, [0, 20])
    since = bench.bench_cycle
    bench.rd.push(addr=5)
    await bench.drain()
    assert bench.responses(since)[0][3] == 1, "double error not flagged uncorrectable"
    assert not bench.mem_writes(addr=5, since=since), "an uncorrectable word was written back"

    # A single error ahead of the sweep pointer: found by a scrub read, written back.
    target = (bench.spec_cycle // bench.frame_len + 8) % bench.depth
    bench.sram.flip_now(target, [bench.data_w + 1])
    since = bench.bench_cycle
    await bench.run(bench.frame_len * 12 + READ_LAT)
    scrub_reports = [got for _, got in bench.pulses("corr_pulse", since)
                     if got["err_from_scrub"] and got["corr_addr"] == target]
    assert scrub_reports, f"the sweep did not report address {target}"
    assert bench.mem_writes(addr=target, since=since), "the sweep's correction was not written back"
    bench.finish("gate-level write, read, errors, scrub")
