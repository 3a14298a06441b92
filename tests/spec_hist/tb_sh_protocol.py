"""spec_hist with a source that breaks the valid/ready rule while in_ready is low (the clear
after reset): an offer dropped, and an offer whose value changes. With the checkers each must
stop the simulation at the input assertion; without them the block must ignore the offers and
go on as the model says. Also without the checkers, states only an upset can make with
TMR_CTRL = 0 (an illegal state, a pointer out of range) and the period number wrapping."""

import random

import cocotb

from spec_hist import sh_stim
from spec_hist.sh_bench import CTRL_TMR, Bench, params
from spec_hist.sh_model import ACCUM, CLEAR, DRAIN, DRAIN_CYCLES, INIT, READOUT, header_fields


async def broken_offers(dut, seed, kind):
    bench = Bench(dut, seed)
    await bench.start()
    await bench.until_state(CLEAR)
    start = bench.cycle + 3
    value = bench.rng.getrandbits(bench.params.value_w)
    for cycle in range(start, start + 3):
        bench.override[cycle] = {"in_valid": 1, "in_value": value}
    if kind == "dropped":
        bench.override[start + 3] = {"in_valid": 0}
    else:
        bench.override[start + 3] = {"in_valid": 1, "in_value": value ^ 1}
        bench.override[start + 4] = {"in_valid": 0}
    dut._log.info("%s offer: driven in cycle %d, in_ready low", kind, start + 3)
    await bench.run(10)
    return bench


@cocotb.test()
async def dropped_offer(dut):
    await broken_offers(dut, 601, "dropped")


@cocotb.test()
async def changed_offer(dut):
    await broken_offers(dut, 602, "changed")


@cocotb.test()
async def broken_source_safe(dut):
    """Without the checkers: broken offers in the clear are never counted."""
    for kind in ("dropped", "changed"):
        bench = await broken_offers(dut, 603, kind)
        bench.feed(sh_stim.uniform_bins(bench.rng, bench.params.num_bins, 300))
        await bench.drain()
        assert bench.readout_checks == 1


def ctrl_fields(prm):
    """Bit positions of the bank control register's fields (ctrl_state_t, MSB first: state,
    acc_bank, pending, late, ptr, period)."""
    ptr = 16
    late = ptr + prm.bin_w
    return {"period": 0, "ptr": ptr, "late": late, "pending": late + 1, "acc_bank": late + 2,
            "state": late + 3}


async def force_ctrl(bench, field, value):
    """Without TMR the one copy holds the state: write a field of it just after the next rising
    edge, and let the model hold the same value from that cycle."""
    prm = bench.params
    width = {"state": 3, "ptr": prm.bin_w, "period": 16}[field]

    def apply(model):
        setattr(model, field, value)
    bench.mirror_at.setdefault(bench.cycle, []).append(
        (bench.handle(CTRL_TMR), ctrl_fields(prm)[field], width, value, apply))
    await bench.one_cycle()


@cocotb.test()
async def illegal_states_without_tmr(dut):
    """Each illegal state code, forced in CLEAR, ACCUM, DRAIN and READOUT, goes to INIT with
    every field at its reset value and the clear restarts; a CLEAR pointer at or above
    NUM_BINS goes to INIT; a DRAIN pointer above DRAIN_CYCLES - 1 is reloaded."""
    prm = params()
    assert prm.tmr_ctrl == 0, "needs TMR_CTRL = 0: one copy to upset"
    rng = random.Random(607)
    bench = Bench(dut, 607)
    await bench.start()
    bench.tally_check = False
    bench.consumer.ready_prob = 0.8
    bench.feed(sh_stim.uniform_bins(rng, prm.num_bins, 10 ** 9), gap_prob=0.2)
    for code in (5, 6, 7):
        for state in (CLEAR, ACCUM, DRAIN, READOUT):
            if state == CLEAR:
                await bench.reset(1)
                await bench.until_state(CLEAR)
            else:
                await bench.until_accum()
                bench.period_end_at.add(bench.cycle + (5 if state == ACCUM else 0))
            await bench.until_state(state)
            await bench.run(rng.randrange(0, 3))
            dut._log.info("state code %d forced in %s", code, state)
            await force_ctrl(bench, "state", code)
            assert bench.model.state == INIT
            await bench.until_accum()
    if prm.num_bins < 1 << prm.bin_w:
        await bench.reset(1)
        await bench.run(10)
        await force_ctrl(bench, "ptr", (1 << prm.bin_w) - 1)
        assert bench.model.state == INIT
    await bench.until_accum()
    bench.period_end_at.add(bench.cycle)
    await bench.run(2)
    await force_ctrl(bench, "ptr", (1 << prm.bin_w) - 1)
    assert bench.model.state == DRAIN and bench.model.ptr == DRAIN_CYCLES - 1
    await bench.drain(finish_source=False)
    bench.tally_check = True
    bench.feed(sh_stim.uniform_bins(rng, prm.num_bins, 500))
    await bench.drain()
    assert bench.readout_checks >= 1 and bench.model.state == ACCUM


@cocotb.test()
async def period_number_wraps(dut):
    """The period number forced near its end: headers 0xFFFE, 0xFFFF, then 0 again."""
    prm = params()
    assert prm.tmr_ctrl == 0, "needs TMR_CTRL = 0: one copy to set"
    bench = Bench(dut, 608)
    await bench.start()
    await bench.until_accum()
    await force_ctrl(bench, "period", 0xFFFE)
    bench.tally_check = False
    for _ in range(3):
        bench.feed(sh_stim.uniform_bins(bench.rng, prm.num_bins, 50))
        await bench.drain()
    periods = [header_fields([w for _, w, _, _ in r])["period"] for r in bench.readouts[-3:]]
    assert periods == [0xFFFE, 0xFFFF, 0x0000], periods
    assert READOUT == 4
