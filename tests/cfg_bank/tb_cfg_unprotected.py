"""cfg_bank upsets outside the replicas, and upsets while rst_n is low.

One upset in each unprotected flop (setup-phase flag, read-data register, status registers,
sticky bits, upset counter, interrupt flop), with the effect the specification's table of
unprotected registers gives it, checked directly and against the model (which takes the same
flip). Built without the checkers, since each of these upsets (but the status one) breaks a rule
that a bound checker watches; with the checkers, each such test must stop at that assertion.
Single-replica upsets of every TMR register while rst_n is low, and in the cycle in which rst_n
falls, change no output and leave nothing flagged. And a reset in a read's access phase.
"""

import cocotb
from cocotb.triggers import ReadWrite, RisingEdge

from cfg_bank.apb import Transfer
from cfg_bank.cb_bench import Bench
from cfg_bank.cb_model import (CTL_LOCK, FULL_STROBE, IRQ_EN, LOCK, UPSET_CFG, UPSET_COUNT,
                               UPSET_CTL, WORD_MASK)

SEED = 91
# The unprotected flops, by the specification's unit and register names.
SETUP_FLAG = "u_apb_if.setup_seen_q"
READ_DATA = "u_apb_if.rdata_q"
STATUS = "u_status.status_apb_value_q"
STICKY_CFG = "u_upset_mon.cfg_sticky_q"
STICKY_CTL = "u_upset_mon.ctl_sticky_q"
COUNTER = "u_upset_mon.count_q"
IRQ_FLOP = "u_upset_mon.upset_irq"


def handle_of(dut, path):
    obj = dut
    for part in path.split("."):
        obj = getattr(obj, part)
    return obj


async def deposit(bench, path, bit, update_model):
    """Flip one bit of a flop just after the next rising edge, as the bench does for replicas,
    and the same bit of the model's state."""
    handle = handle_of(bench.dut, path)
    await RisingEdge(bench.dut.clk)
    await ReadWrite()
    value = int(handle.value) ^ (1 << bit)
    handle.value = value
    update_model()
    return handle, value


async def step_with_upset(bench, path, bit, update_model):
    """One bench cycle with the flip in it; checks that it landed."""
    task = cocotb.start_soon(deposit(bench, path, bit, update_model))
    await bench.step()
    assert task.done(), "the upset was not deposited in the cycle"
    handle, value = task.result()
    return handle, value


def flip_attr(model, name, bit):
    def update():
        setattr(model, name, getattr(model, name) ^ (1 << bit))
    return update


async def unlocked_bench(dut, seed):
    bench = Bench(dut, seed)
    await bench.start()
    await bench.write_ok(LOCK, bench.params.key)
    await bench.run(2)
    return bench


def stored_index(bench):
    prm = bench.params
    return next(n for n in range(prm.num_regs) if prm.writable_masks[n] & 0xFF)


def cfg_word(bench, index):
    return (int(bench.dut.cfg_value.value) >> (32 * index)) & WORD_MASK


@cocotb.test()
async def setup_flag_upset(dut):
    """The setup-phase flag cleared in a write's access phase: the access is answered with
    pslverr and the write refused. Set in an idle cycle: nothing happens. Set in a cycle with an
    access that has no setup phase (a master breaking the protocol): that one access is taken."""
    bench = await unlocked_bench(dut, SEED)
    prm = bench.params
    index = stored_index(bench)
    addr = prm.cfg_offset(index)
    old = cfg_word(bench, index)
    new = old ^ (prm.writable_masks[index] & 0xFF)
    bench.driver.push(Transfer(addr=addr, write=1, data=new, strobe=FULL_STROBE))
    await bench.step()                                   # setup phase
    await step_with_upset(bench, SETUP_FLAG, 0, flip_attr(bench.model, "setup_q", 0))
    done = bench.monitor.completed[-1]
    assert done.error == 1, "the access after a cleared setup flag was not refused"
    await bench.step()
    assert cfg_word(bench, index) == old, "the refused write changed the register"
    # Set in an idle cycle: reloaded at the next edge, no response, nothing written.
    await bench.run(2)
    await step_with_upset(bench, SETUP_FLAG, 0, flip_attr(bench.model, "setup_q", 0))
    assert int(dut.pready.value) == 0
    await bench.run(2)
    assert cfg_word(bench, index) == old
    # Set in the cycle of an access without a setup phase: accepted.
    bench.raw.append(dict(psel=1, penable=1, pwrite=1, paddr=addr, pwdata=new,
                          pstrb=FULL_STROBE, pprot=0))
    await step_with_upset(bench, SETUP_FLAG, 0, flip_attr(bench.model, "setup_q", 0))
    assert (int(dut.pready.value), int(dut.pslverr.value)) == (1, 0), \
        "the access without setup was not taken with the flag set"
    await bench.step()
    assert cfg_word(bench, index) == new, "the access taken with the flag set did not write"


@cocotb.test()
async def read_data_upset_in_read(dut):
    """A bit of the read-data register flipped in a read's access phase: that read returns the
    value with the bit flipped; the next read is right."""
    bench = await unlocked_bench(dut, SEED + 1)
    prm = bench.params
    index = stored_index(bench)
    addr = prm.cfg_offset(index)
    value = cfg_word(bench, index)
    bit = bench.rng.randrange(32)
    bench.driver.push(Transfer(addr=addr, write=0))
    await bench.step()                                   # setup phase
    await step_with_upset(bench, READ_DATA, bit, flip_attr(bench.model, "prdata_q", bit))
    done = bench.monitor.completed[-1]
    assert done.error == 0 and done.rdata == value ^ (1 << bit), \
        f"read {done.rdata:#x}, expected {value:#x} with bit {bit} flipped"
    await bench.step()
    assert int(dut.prdata.value) == 0, "prdata not zero after the read"
    assert await bench.read_ok(addr) == value


@cocotb.test()
async def read_data_upset_idle(dut):
    """A bit of the read-data register flipped outside a read: prdata is nonzero for that one
    cycle, zero again in the next."""
    bench = await unlocked_bench(dut, SEED + 2)
    bit = bench.rng.randrange(32)
    await step_with_upset(bench, READ_DATA, bit, flip_attr(bench.model, "prdata_q", bit))
    assert int(dut.prdata.value) == 1 << bit, f"prdata {int(dut.prdata.value):#x}"
    await bench.step()
    assert int(dut.prdata.value) == 0, "prdata still nonzero a cycle after the upset"
    await bench.read_ok(UPSET_COUNT)


@cocotb.test()
async def status_upset(dut):
    """A bit of a status register flipped in a status read's setup phase: that read returns the
    word with the bit flipped; the register is sampled again at the next edge, so the next read
    is right. No bound checker holds the status words: this runs with the checkers too."""
    bench = await unlocked_bench(dut, SEED + 3)
    prm = bench.params
    bench.random_status = False
    bench.status = [bench.rng.getrandbits(32) for _ in range(prm.num_status)]
    await bench.run(2)
    status_index = bench.rng.randrange(prm.num_status)
    bit = bench.rng.randrange(32)

    def update():
        bench.model.status_q[status_index] ^= 1 << bit

    bench.driver.push(Transfer(addr=prm.status_offset(status_index), write=0))
    await step_with_upset(bench, STATUS, 32 * status_index + bit, update)   # setup phase
    await bench.step()                                                       # access phase
    done = bench.monitor.completed[-1]
    want = bench.status[status_index] ^ (1 << bit)
    assert done.error == 0 and done.rdata == want, f"STATUS read {done.rdata:#x}, want {want:#x}"
    assert await bench.read_ok(prm.status_offset(status_index)) == bench.status[status_index]


@cocotb.test()
async def sticky_upset_set(dut):
    """A clear sticky bit of UPSET_CFG set by an upset, with the interrupt enabled: it reads as
    set and raises a spurious interrupt from the next cycle, with no count; a write of 1 clears
    it. The same for a bit of UPSET_CTL."""
    bench = await unlocked_bench(dut, SEED + 4)
    index = stored_index(bench)
    await bench.write_ok(IRQ_EN, 1)
    await bench.run(2)
    for path, attr, bit, offset in ((STICKY_CFG, "sticky_cfg", index, UPSET_CFG),
                                    (STICKY_CTL, "sticky_ctl", CTL_LOCK, UPSET_CTL)):
        await step_with_upset(bench, path, bit, flip_attr(bench.model, attr, bit))
        assert int(dut.upset_irq.value) == 0
        await bench.step()
        assert int(dut.upset_irq.value) == 1, "no interrupt from a sticky bit set by an upset"
        assert await bench.read_ok(offset) == 1 << bit
        assert await bench.read_ok(UPSET_COUNT) == 0, "an upset of a sticky bit was counted"
        await bench.write_ok(offset, 1 << bit)
        await bench.run(2)
        assert await bench.read_ok(offset) == 0
        assert int(dut.upset_irq.value) == 0


@cocotb.test()
async def sticky_upset_cleared(dut):
    """A sticky bit set by a real replica upset, then cleared by an upset of its own flop: the
    report is lost (reads 0, the interrupt falls), the count stays."""
    bench = await unlocked_bench(dut, SEED + 5)
    assert bench.params.tmr_ctrl, "needs TMR_CTRL = 1: a real upset must set the bit first"
    index = stored_index(bench)
    await bench.write_ok(IRQ_EN, 1)
    bench.upset_next(index, bench.rng.randrange(3), bench.rng.randrange(32))
    await bench.run(3)
    assert int(dut.upset_irq.value) == 1
    await step_with_upset(bench, STICKY_CFG, index, flip_attr(bench.model, "sticky_cfg", index))
    await bench.step()
    assert int(dut.upset_irq.value) == 0, "the interrupt stayed after its sticky bit was lost"
    assert await bench.read_ok(UPSET_CFG) == 0
    assert await bench.read_ok(UPSET_COUNT) == 1


@cocotb.test()
async def counter_upset(dut):
    """A bit of the upset counter flipped: it reads the wrong count, and the next disagreement
    counts on from it; a write clears it."""
    bench = await unlocked_bench(dut, SEED + 6)
    prm = bench.params
    bit = bench.rng.randrange(prm.count_w)
    await step_with_upset(bench, COUNTER, bit, flip_attr(bench.model, "count", bit))
    assert await bench.read_ok(UPSET_COUNT) == 1 << bit
    if prm.tmr_ctrl:
        bench.upset_next(stored_index(bench), bench.rng.randrange(3), bench.rng.randrange(32))
        await bench.run(2)
        assert await bench.read_ok(UPSET_COUNT) == min((1 << bit) + 1, prm.count_max)
    await bench.write_ok(UPSET_COUNT, 0)
    assert await bench.read_ok(UPSET_COUNT) == 0


@cocotb.test()
async def irq_upset(dut):
    """The interrupt flop flipped with no sticky bit set: upset_irq is high for that one cycle
    and low again from the next edge."""
    bench = await unlocked_bench(dut, SEED + 7)
    await bench.write_ok(IRQ_EN, 1)
    await bench.run(2)
    await step_with_upset(bench, IRQ_FLOP, 0, flip_attr(bench.model, "irq", 0))
    assert int(dut.upset_irq.value) == 1
    await bench.step()
    assert int(dut.upset_irq.value) == 0, "upset_irq wrong for more than one cycle"


def replica_targets(bench):
    prm = bench.params
    targets = [index for index in range(prm.num_regs) if prm.stored(index)]
    return targets + (["lock", "irq_en"] if prm.tmr_ctrl else [])


async def deposit_replicas(bench, flips):
    """Flip one bit of one replica of each target just after the next rising edge, without
    telling the model: in reset it holds every register at its reset value."""
    await RisingEdge(bench.dut.clk)
    await ReadWrite()
    landed = []
    for target, replica, bit in flips:
        handle = bench.replica_handle(target)
        width = len(handle) // bench.params.num_rep
        value = int(handle.value) ^ (1 << (replica * width + bit))
        handle.value = value
        landed.append((handle, value))
    return landed


def replicas_agree(bench, handle):
    width = len(handle) // bench.params.num_rep
    value = int(handle.value)
    return len({(value >> (i * width)) & ((1 << width) - 1)
                for i in range(bench.params.num_rep)}) == 1


RESET_CYCLES = 4


async def upset_in_reset_cycle(bench, position):
    """A reset of RESET_CYCLES cycles, the first being the one in which rst_n falls, with one
    replica of every TMR register upset in reset cycle position: no output changes (the voted
    values are the reset values), the next edge resets the replica, and after the release no
    sticky bit is set and the count is zero."""
    prm, rng = bench.params, bench.rng
    await bench.write_ok(LOCK, prm.key)
    await bench.write_ok(IRQ_EN, 1)
    bench.rst_n = 0
    bench.driver.abandon()
    landed = []
    for cycle in range(RESET_CYCLES):
        if cycle == position:
            flips = [(target, rng.randrange(prm.num_rep),
                      0 if target in ("lock", "irq_en") else rng.randrange(32))
                     for target in replica_targets(bench)]
            task = cocotb.start_soon(deposit_replicas(bench, flips))
            await bench.step()
            landed = task.result()
            for handle, value in landed:
                assert int(handle.value) == value, "a replica upset in reset did not land"
        else:
            await bench.step()
            if cycle == position + 1:
                assert all(replicas_agree(bench, handle) for handle, _ in landed), \
                    "a replica upset in reset outlived the next edge"
    bench.rst_n = 1
    await bench.step()                             # release: the edge before it was in reset
    assert all(replicas_agree(bench, handle) for handle, _ in landed), \
        "a replica upset in the last reset cycle outlived the next edge"
    await bench.run(2)
    await check_nothing_flagged(bench, f"upset in reset cycle {position}")


@cocotb.test()
async def upsets_in_reset(dut):
    """Replica upsets in each reset cycle after the one in which rst_n fell but the last; then
    in the cycle in which rst_n falls asynchronously, after the sample point."""
    bench = Bench(dut, SEED + 8)
    await bench.start()
    prm, rng = bench.params, bench.rng
    for position in range(1, RESET_CYCLES - 1):
        await upset_in_reset_cycle(bench, position)
    await bench.write_ok(LOCK, prm.key)
    for target in replica_targets(bench):
        bench.upset_next(target, rng.randrange(prm.num_rep),
                         0 if target in ("lock", "irq_en") else rng.randrange(32))
    bench.reset_after_sample()
    await bench.step()
    await bench.reset(2)
    await bench.run(2)
    await check_nothing_flagged(bench, "upset in the cycle rst_n fell")


@cocotb.test()
async def upset_in_last_reset_cycle(dut):
    """Replica upsets in the last reset cycle: the edge ending it is still in reset, so nothing
    is counted or flagged and the replicas are reset."""
    bench = Bench(dut, SEED + 10)
    await bench.start()
    await upset_in_reset_cycle(bench, RESET_CYCLES - 1)


async def check_nothing_flagged(bench, where):
    prm = bench.params
    assert await bench.read_ok(UPSET_CFG) == 0, f"{where}: UPSET_CFG set"
    assert await bench.read_ok(UPSET_CTL) == 0, f"{where}: UPSET_CTL set"
    assert await bench.read_ok(UPSET_COUNT) == 0, f"{where}: counted"
    assert await bench.read_ok(LOCK) == 1, f"{where}: not locked"
    assert int(bench.dut.upset_irq.value) == 0
    for index in range(prm.num_regs):
        assert cfg_word(bench, index) == prm.reset_values[index], f"{where}: CFG[{index}]"


@cocotb.test()
async def reset_in_read(dut):
    """Reset in a read's access phase, held from the cycle's start and falling after its sample
    point: the read is dropped, prdata is zero, and the bank is at reset afterwards."""
    bench = await unlocked_bench(dut, SEED + 9)
    prm = bench.params
    index = stored_index(bench)
    addr = prm.cfg_offset(index)
    await bench.write_ok(addr, bench.rng.getrandbits(32))
    for late in (False, True):
        bench.driver.push(Transfer(addr=addr, write=0))
        await bench.step()                               # setup phase
        if late:
            bench.reset_after_sample()
            await bench.step()                           # access phase, reset falls after it
        else:
            await bench.reset_cycle(dict(psel=1, penable=1, pwrite=0, paddr=addr, pwdata=0,
                                         pstrb=0, pprot=0))
            assert int(dut.prdata.value) == 0, "prdata not zero in reset"
        await bench.reset(2)
        assert cfg_word(bench, index) == prm.reset_values[index]
        assert await bench.read_ok(addr) == prm.reset_values[index]
        await bench.write_ok(LOCK, prm.key)
