"""Gate-level tests of cfg_bank's netlist in Icarus with the sky130hd cell models.

From unknown values through reset: every output known and at its reset value. Then one top-level
test against the register model, every output compared in every cycle: reads and writes of every
register kind, byte lanes and writable masks, every kind of error response with nothing changed,
the write lock and its keys, back-to-back transfers, single-replica upsets forced on the
replica nets (healed, flagged, counted, interrupting, cleared), resets in operation and random
traffic."""

import random

import cocotb
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from bench_util import Resolved, unknown_outputs
from cfg_bank.apb import Transfer
from cfg_bank.cb_bench import (CFG_TMR, IRQ_EN_TMR, LOCK_TMR, OUTPUTS, Bench, build_params,
                               start_clock)
from cfg_bank.cb_model import (FULL_STROBE, IRQ_EN, KIND_BANK, KIND_CFG, KIND_NONE, KIND_STATUS,
                               LOCK, UPSET_CFG, UPSET_COUNT, UPSET_CTL, WORD_MASK, CfgBankModel,
                               Inputs, Params, strobe_bits)

# Every output is control state or comes from it: prdata is the read-data register, which reset
# clears, and cfg_value the voted registers, which reset sets to their reset values. None is
# left out.
CONTROL_OUTPUTS = OUTPUTS
RESET_CYCLES = 4
RUN_CYCLES = 16
NUM_RANDOM = 1500
BANK_OFFSETS = (LOCK, IRQ_EN, UPSET_CFG, UPSET_CTL, UPSET_COUNT)

def unknown_controls(dut):
    return unknown_outputs(dut, CONTROL_OUTPUTS)


def check_port_widths(dut, prm):
    """The netlist's flattened ports match the parameters the model runs with."""
    widths = {"paddr": prm.addr_w, "pwdata": 32, "pstrb": 4, "pprot": 3, "prdata": 32,
              "status_in": 32 * prm.num_status, "cfg_value": 32 * prm.num_regs}
    wrong = {name: (len(getattr(dut, name)), width) for name, width in widths.items()
             if len(getattr(dut, name)) != width}
    assert not wrong, f"netlist port widths (netlist, expected): {wrong}"


def packed_reset_values(prm):
    return sum(value << (32 * index) for index, value in enumerate(prm.reset_values))


@cocotb.test()
async def gate_reset_from_x(dut):
    """Every flop starts unknown. rst_n is held low from time zero with every other input driven
    (random bus pins, access phases among them, random status words): the asynchronous reset
    makes every output known before the first clock edge, with its reset value (cfg_value the
    reset values, prdata and upset_irq zero, pready = psel & penable with pslverr beside it),
    and they stay so through reset. Released with the bus idle, every output stays known and
    equal to the model's in every cycle after: prdata, pready, pslverr and upset_irq low,
    cfg_value the reset values."""
    prm = Params.from_dict(build_params())
    check_port_widths(dut, prm)
    assert unknown_controls(dut), "outputs were already known before reset: nothing started from X"
    rng = random.Random(5)
    model = CfgBankModel(prm)
    reset_cfg = packed_reset_values(prm)

    def drive(rst_n, pins):
        status = tuple(rng.getrandbits(32) for _ in range(prm.num_status))
        dut.rst_n.value = rst_n
        for name, value in pins.items():
            getattr(dut, name).value = value
        dut.status_in.value = sum(word << (32 * index) for index, word in enumerate(status))
        return Inputs(rst_n=rst_n, status_in=status, **pins)

    def random_pins(psel=None, penable=None):
        return dict(psel=rng.getrandbits(1) if psel is None else psel,
                    penable=rng.getrandbits(1) if penable is None else penable,
                    pwrite=rng.getrandbits(1), paddr=rng.getrandbits(prm.addr_w),
                    pwdata=rng.getrandbits(32), pstrb=rng.getrandbits(4),
                    pprot=rng.getrandbits(3))

    def check(label, inputs):
        unknown = unknown_controls(dut)
        assert not unknown, f"{label}: outputs unknown: {unknown}"
        got = {name: int(getattr(dut, name).value) for name in CONTROL_OUTPUTS}
        want = model.cycle(inputs).as_dict()
        assert got == want, f"{label}: outputs {got}, model {want}"
        access = inputs.psel & inputs.penable
        assert got["cfg_value"] == reset_cfg, f"{label}: cfg_value not the reset values"
        assert (got["prdata"], got["upset_irq"]) == (0, 0), f"{label}: prdata or upset_irq"
        assert got["pready"] == access, f"{label}: pready is not psel & penable"
        assert got["pslverr"] == (access if not inputs.rst_n else 0), f"{label}: pslverr"

    # Before the first edge, a read access to a mapped register: pslverr can only come from the
    # setup-phase flag that reset clears. Then a write access to an unmapped address.
    inputs = drive(0, dict(random_pins(psel=1, penable=1), pwrite=0, pstrb=0,
                           paddr=prm.cfg_offset(rng.randrange(prm.num_regs))))
    await Timer(5, "ns")
    check("rst_n low, before the first clock edge, read access", inputs)
    inputs = drive(0, dict(random_pins(psel=1, penable=1), pwrite=1, paddr=0x114))
    await Timer(5, "ns")
    check("rst_n low, before the first clock edge, write access", inputs)
    await start_clock(dut)
    access_cycles = 0
    for cycle in range(RESET_CYCLES):
        await RisingEdge(dut.clk)
        # Odd cycles: an access phase to a mapped register; even cycles: any pins.
        pins = random_pins(psel=1, penable=1) if cycle % 2 else random_pins()
        if cycle % 2:
            pins["paddr"] = prm.cfg_offset(rng.randrange(prm.num_regs))
        inputs = drive(0, pins)
        access_cycles += inputs.psel & inputs.penable
        await FallingEdge(dut.clk)
        check(f"reset cycle {cycle}", inputs)
    assert access_cycles, "no access phase driven during reset"
    # Synchronous release (cycle -1); the bus idle with junk on the other pins.
    for cycle in range(-1, RUN_CYCLES):
        await RisingEdge(dut.clk)
        inputs = drive(1, random_pins(psel=0, penable=0))
        await FallingEdge(dut.clk)
        check(f"cycle {cycle} after release", inputs)
    dut._log.info("gate reset from X: %d outputs known before the first edge, through %d reset "
                  "cycles (%d with an access phase) and %d cycles after release",
                  len(CONTROL_OUTPUTS), RESET_CYCLES, access_cycles, RUN_CYCLES + 1)


class ReplicaBits:
    """One TMR register's replicas in the netlist, where each replica bit is a net of its own
    (replica r, bit b is replica_q[r * width + b]). Synthesis removed the flops of read-only
    bits (the specification's TMR section), so only the writable bits are here. Written as a
    whole as the bench writes the RTL's replica_q: the changed bits are forced for the rest of
    the cycle, which the voters see, and released after the next rising edge, where voter
    refresh has loaded every replica flop with the voted value."""

    RELEASE_DELAY_PS = 500

    def __init__(self, dut, path, width, mask, num_rep):
        self.dut = dut
        self.width = width * num_rep
        self.bits = {}
        for replica in range(num_rep):
            for bit in range(width):
                if mask >> bit & 1:
                    index = replica * width + bit
                    self.bits[index] = dut[f"\\{path}[{index}] "]
        self.forced = []

    def __len__(self):
        return self.width

    @property
    def value(self):
        total = 0
        for index, handle in self.bits.items():
            bit = handle.value
            assert bit.is_resolvable, f"replica bit {index} unknown"
            total |= int(bit) << index
        return total

    @value.setter
    def value(self, new):
        assert not self.forced, "a second upset of one register before the first was released"
        old = self.value
        for index in range(self.width):
            if (old ^ new) >> index & 1:
                assert index in self.bits, f"upset of replica bit {index}, which has no flop"
                self.bits[index].value = Force((new >> index) & 1)
                self.forced.append(self.bits[index])
        cocotb.start_soon(self.release())

    async def release(self):
        await RisingEdge(self.dut.clk)
        await Timer(self.RELEASE_DELAY_PS, "ps")
        for handle in self.forced:
            handle.value = Release()
        self.forced = []


class GateBench(Bench):
    """The block's bench on the netlist: outputs read through Resolved, replica upsets through
    ReplicaBits."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.out_handles = {name: Resolved(handle) for name, handle in self.out_handles.items()}
        self.replicas = {}

    def replica_handle(self, target):
        if target not in self.replicas:
            path = {"lock": LOCK_TMR, "irq_en": IRQ_EN_TMR}.get(target)
            if path:
                width, mask = 1, 1
            else:
                path, width = CFG_TMR.format(target), 32
                mask = self.params.writable_masks[target]
            self.replicas[target] = ReplicaBits(self.dut, path, width, mask, self.params.num_rep)
        return self.replicas[target]

    def cfg_word(self, index):
        return (self.out_handles["cfg_value"].value >> (32 * index)) & WORD_MASK


def after_write(prm, index, old, data, strobe):
    """CFG[index] after a granted write: the writable bits of the strobed lanes take the data."""
    enable = strobe_bits(strobe) & prm.writable_masks[index]
    return (old & ~enable) | (data & enable)


async def unlock(bench):
    await bench.write_ok(LOCK, bench.params.key)
    assert await bench.read_ok(LOCK) == 0, "KEY on all lanes did not unlock"


async def snapshot(bench):
    """Every register but the status words, read over the bus."""
    prm = bench.params
    values = {f"CFG[{index}]": await bench.read_ok(prm.cfg_offset(index))
              for index in range(prm.num_regs)}
    for offset in BANK_OFFSETS:
        values[hex(offset)] = await bench.read_ok(offset)
    return values


async def refused(bench, addr, write, data=WORD_MASK, strobe=FULL_STROBE):
    done = await (bench.write(addr, data, strobe) if write else bench.read(addr))
    assert done.error == 1, f"{'write' if write else 'read'} @ {addr:#x}: no pslverr"
    assert done.rdata == 0, f"refused transfer @ {addr:#x} returned {done.rdata:#x}"


def random_transfer(bench):
    """A transfer to a random register kind, or a misaligned or unmapped address."""
    prm, rng = bench.params, bench.rng
    kind = rng.choices(["cfg", "status", "lock", "bank", "misaligned", "unmapped"],
                       weights=[45, 10, 12, 15, 8, 10])[0]
    write, data = rng.getrandbits(1), rng.choice([rng.getrandbits(32), WORD_MASK, 0])
    if kind == "cfg":
        addr = prm.cfg_offset(rng.randrange(prm.num_regs))
    elif kind == "status":
        addr = prm.status_offset(rng.randrange(prm.num_status))
    elif kind == "lock":
        addr, data = LOCK, rng.choice([prm.key, prm.key, data])
    elif kind == "bank":
        addr = rng.choice(BANK_OFFSETS[1:])
    elif kind == "misaligned":
        addr = rng.choice([prm.cfg_offset(rng.randrange(prm.num_regs)), LOCK,
                           prm.status_offset(0)]) + rng.randrange(1, 4)
    else:
        addr = rng.choice(prm.unmapped_offsets())
    strobe = rng.choice([FULL_STROBE, FULL_STROBE, rng.getrandbits(4)]) if write else 0
    return Transfer(addr=addr, write=write, data=data, strobe=strobe, prot=rng.getrandbits(3),
                    gap=rng.choice([0, 0, 1, 3]))


@cocotb.test()
async def gate_registers_errors_lock_reset(dut):
    """Against the register model in every cycle (prdata, pready, pslverr, cfg_value,
    upset_irq), with random status words in every cycle: reset values of every register;
    locked out of reset (a configuration write refused), wrong keys and KEY on fewer lanes keep
    it locked, KEY unlocks; every CFG register written with all ones, all zeros, single lanes and
    no lane, read back through the writable mask; a write and a read back to back; IRQ_EN,
    UPSET_CFG, UPSET_CTL and UPSET_COUNT written; every status register read; every error
    response (misaligned, unmapped, status write, configuration write while locked) with zero
    read data and nothing changed; single-replica upsets of CFG registers, the lock and the
    interrupt enable (cfg_value unchanged, sticky bits, the counter counting two at one edge
    once, upset_irq), cleared by W1C with and without their lane and by a WC write; resets in a
    setup and in an access phase with the write not performed; random traffic over every kind
    with resets under it."""
    bench = GateBench(dut, seed=31)
    prm, rng = bench.params, bench.rng
    await bench.start()

    # Reset values, and locked.
    for index in range(prm.num_regs):
        assert bench.cfg_word(index) == prm.reset_values[index], f"cfg_value[{index}]"
        assert await bench.read_ok(prm.cfg_offset(index)) == prm.reset_values[index]
    for offset, reset in ((LOCK, 1), (IRQ_EN, 0), (UPSET_CFG, 0), (UPSET_CTL, 0),
                          (UPSET_COUNT, 0)):
        value = await bench.read_ok(offset)
        assert value == reset, f"register {offset:#x} read {value:#x}, reset value {reset:#x}"
    assert (await bench.write(prm.cfg_offset(0), WORD_MASK)).error == 1, "written while locked"
    for wrong in (prm.key ^ 1, prm.key ^ (1 << 31), 0, WORD_MASK):
        await bench.write_ok(LOCK, wrong)
        assert await bench.read_ok(LOCK) == 1, f"unlocked by {wrong:#010x}"
    for strobe in (0b0111, 0b1110, 0b0001, 0):
        await bench.write_ok(LOCK, prm.key, strobe)
        assert await bench.read_ok(LOCK) == 1, f"unlocked by KEY on lanes {strobe:04b}"
    await unlock(bench)

    # Every CFG register through its writable mask and byte lanes.
    for index in range(prm.num_regs):
        addr = prm.cfg_offset(index)
        mask, reset = prm.writable_masks[index], prm.reset_values[index]
        await bench.write_ok(addr, WORD_MASK)
        assert await bench.read_ok(addr) == mask | reset, f"CFG[{index}] all ones"
        await bench.write_ok(addr, 0)
        old = reset & ~mask & WORD_MASK
        assert await bench.read_ok(addr) == old, f"CFG[{index}] all zeros"
        for strobe in (1 << rng.randrange(4), rng.getrandbits(4), FULL_STROBE):
            data = rng.getrandbits(32)
            await bench.write_ok(addr, data, strobe)
            old = after_write(prm, index, old, data, strobe)
            assert await bench.read_ok(addr) == old, f"CFG[{index}] lanes {strobe:04b}"
            assert bench.cfg_word(index) == old, f"cfg_value[{index}] lanes {strobe:04b}"
        await bench.write_ok(addr, ~old & WORD_MASK, 0)
        assert await bench.read_ok(addr) == old, f"CFG[{index}]: a write with no lane changed it"

    # A write and a read of the same register back to back: the read sees the new value.
    index = 3
    data = rng.getrandbits(32)
    bench.driver.push(bench.driver_transfer(prm.cfg_offset(index), write=1, data=data,
                                            strobe=FULL_STROBE))
    bench.driver.push(bench.driver_transfer(prm.cfg_offset(index)))
    count = len(bench.monitor.completed)
    await bench.drain()
    await bench.run(1)
    write_done, read_done = bench.monitor.completed[count:count + 2]
    assert read_done.setup_cycle == write_done.setup_cycle + 2, "not back to back"
    want = after_write(prm, index, 0, data, FULL_STROBE) | \
        (prm.reset_values[index] & ~prm.writable_masks[index] & WORD_MASK)
    assert (write_done.error, read_done.error, read_done.rdata) == (0, 0, want), \
        f"back to back: {write_done}, then read {read_done.rdata:#x}, expected {want:#x}"

    # The bank's own registers: IRQ_EN in lane 0 only; W1C and WC writes accepted.
    await bench.write_ok(IRQ_EN, WORD_MASK)
    assert await bench.read_ok(IRQ_EN) == 1
    await bench.write_ok(IRQ_EN, 0, 0b1110)
    assert await bench.read_ok(IRQ_EN) == 1, "IRQ_EN changed by a write without lane 0"
    for offset in (UPSET_CFG, UPSET_CTL, UPSET_COUNT):
        await bench.write_ok(offset, WORD_MASK)
        assert await bench.read_ok(offset) == 0, f"register {offset:#x} not zero"
    await bench.write_ok(IRQ_EN, 0xFFFF_FFFE)
    assert await bench.read_ok(IRQ_EN) == 0
    for index in range(prm.num_status):
        done = await bench.read(prm.status_offset(index))
        assert done.error == 0, f"STATUS[{index}]: pslverr"

    # Error responses, with everything as it was afterwards.
    await bench.write_ok(IRQ_EN, 1)
    await bench.write_ok(LOCK, 0)                   # locked again
    before = await snapshot(bench)
    for addr in (prm.cfg_offset(5), prm.status_offset(1), LOCK, UPSET_COUNT):
        for low in (1, 2, 3):
            await refused(bench, addr + low, 0)
            await refused(bench, addr + low, 1, data=prm.key)
    unmapped = prm.unmapped_offsets()
    for addr in [0x114, 0x0FC, prm.window - 4] + rng.sample(unmapped, 12):
        assert addr in unmapped, f"{addr:#x} is mapped"
        await refused(bench, addr, 0)
        await refused(bench, addr, 1, data=rng.getrandbits(32), strobe=rng.getrandbits(4))
    for index in range(prm.num_status):
        await refused(bench, prm.status_offset(index), 1, data=rng.getrandbits(32))
    for index in range(prm.num_regs):
        await refused(bench, prm.cfg_offset(index), 1, data=rng.getrandbits(32),
                      strobe=rng.randrange(1, 16))
    assert await snapshot(bench) == before, "a refused transfer changed a register"

    # Single-replica upsets: healed, cfg_value unchanged (the model compares it in every
    # cycle), flagged in the sticky bits and the counter, with the interrupt; W1C and WC clear.
    await bench.write_ok(UPSET_COUNT, 0)
    for target, replica, bit in ((2, 1, 5), ("lock", 0, 0), ("irq_en", 2, 0)):
        bench.upset_next(target, replica, bit)
        await bench.run(3)
    bench.upset_next(7, 0, 24)
    bench.upset_next(prm.num_regs - 1, 2, 16)       # two registers at one edge: counted once
    await bench.run(3)
    cfg_flags = (1 << 2) | (1 << 7) | (1 << (prm.num_regs - 1))
    assert bench.upsets_done == 5, f"{bench.upsets_done} upsets landed"
    assert await bench.read_ok(UPSET_CFG) == cfg_flags, "UPSET_CFG"
    assert await bench.read_ok(UPSET_CTL) == 0b11, "UPSET_CTL"
    assert await bench.read_ok(UPSET_COUNT) == 4, "UPSET_COUNT"
    assert int(dut.upset_irq.value) == 1, "upset_irq low with sticky bits and the enable set"
    await bench.write_ok(UPSET_CFG, cfg_flags & ~(1 << 7))
    assert await bench.read_ok(UPSET_CFG) == 1 << 7, "UPSET_CFG after write 1 to clear"
    await bench.write_ok(UPSET_CFG, WORD_MASK, 0b1110)    # lane 0 not strobed: bit 7 stays
    assert await bench.read_ok(UPSET_CFG) == 1 << 7, "UPSET_CFG cleared without its lane"
    await bench.write_ok(UPSET_CFG, 1 << 7)
    await bench.write_ok(UPSET_CTL, 0b01)
    assert await bench.read_ok(UPSET_CTL) == 0b10
    assert int(dut.upset_irq.value) == 1, "upset_irq low with a sticky bit set"
    await bench.write_ok(UPSET_CTL, 0b10)
    await bench.write_ok(UPSET_COUNT, rng.getrandbits(32))
    assert await bench.read_ok(UPSET_COUNT) == 0, "UPSET_COUNT after a write"
    assert int(dut.upset_irq.value) == 0, "upset_irq high with no sticky bit"
    assert await snapshot(bench) == dict(before, **{hex(UPSET_COUNT): 0}), \
        "an upset changed a register"

    # Reset in a setup phase and in an access phase of a write: the write is not performed.
    index = prm.num_regs - 1
    addr, mask, reset = prm.cfg_offset(index), prm.writable_masks[index], prm.reset_values[index]
    for where in ("setup", "access", "late_access"):
        await unlock(bench)
        await bench.write_ok(IRQ_EN, 1)
        data = ~reset & mask
        pins = dict(psel=1, penable=0, pwrite=1, paddr=addr, pwdata=data, pstrb=FULL_STROBE,
                    pprot=0)
        if where == "setup":
            await bench.reset_cycle(pins)
        else:
            bench.driver.push(bench.driver_transfer(addr, write=1, data=data,
                                                    strobe=FULL_STROBE))
            await bench.step()                      # setup phase
            if where == "access":
                await bench.reset_cycle(dict(pins, penable=1))
            else:
                bench.reset_after_sample()
                await bench.step()                  # access phase; rst_n falls after it
        await bench.reset(2)
        assert bench.cfg_word(index) == reset, f"reset in {where}: the write was performed"
        assert await bench.read_ok(LOCK) == 1, f"reset in {where}: not locked"
        assert await bench.read_ok(IRQ_EN) == 0, f"reset in {where}: IRQ_EN not cleared"

    # Random traffic over every kind, with resets under it.
    await unlock(bench)
    resets = 0
    start = len(bench.monitor.completed)
    for _ in range(NUM_RANDOM):
        bench.driver.push(random_transfer(bench))
    while bench.driver.busy():
        if rng.random() < 0.004:
            resets += 1
            pending = list(bench.driver.queue)
            if rng.getrandbits(1):
                bench.reset_after_sample()
                await bench.step()
            await bench.reset(rng.randrange(1, 4))
            await bench.write_ok(LOCK, prm.key)
            for transfer in pending:
                bench.driver.push(transfer)
            continue
        await bench.step()
    await bench.run(3)
    counts = {}
    for transfer in bench.monitor.completed[start:]:
        key = (prm.decode(transfer.addr)[0], transfer.write, transfer.error)
        counts[key] = counts.get(key, 0) + 1
    for key in [(KIND_CFG, 1, 0), (KIND_CFG, 1, 1), (KIND_CFG, 0, 0), (KIND_STATUS, 0, 0),
                (KIND_STATUS, 1, 1), (KIND_BANK, 1, 0), (KIND_BANK, 0, 0), (KIND_NONE, 0, 1),
                (KIND_NONE, 1, 1)]:
        assert counts.get(key, 0) > 0, f"random traffic: no transfer of (kind, write, error) {key}"
    assert resets > 0, "random traffic: no reset"
    dut._log.info("%d transfers, %d cycles compared, %d upsets, %d random resets; random traffic "
                  "by (kind, write, error): %s", len(bench.monitor.completed), bench.compared,
                  bench.upsets_done, resets, counts)
