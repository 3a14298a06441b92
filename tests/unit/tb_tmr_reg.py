"""ns_tmr_reg bench: reset value, load, hold, single-replica upsets outvoted and healed by refresh,
checked against a replica-level model written from the specification's port list. With
ASYNC_RESET 0 (the memory address register) the replicas have no reset: they hold when rst_n
falls and go on loading and voting at every edge, in reset as out of it.
"""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, ReadWrite, RisingEdge, Timer
from cocotb.utils import get_sim_time

WIDTH = int(os.environ["NS_WIDTH"])
TMR_CTRL = int(os.environ["NS_TMR_CTRL"])
RESET_VALUE = int(os.environ["NS_RESET_VALUE"])
ASYNC_RESET = int(os.environ.get("NS_ASYNC_RESET", "1"))
NUM_REP = 3 if TMR_CTRL else 1
MASK = (1 << WIDTH) - 1


def majority(reps):
    if len(reps) == 1:
        return reps[0]
    first, second, third = reps
    return (first & second) | (first & third) | (second & third)


def pack(values):
    """Packed [NUM_REP-1:0][WIDTH-1:0]: element i at bits i*WIDTH."""
    word = 0
    for index, value in enumerate(values):
        word |= (value & MASK) << (index * WIDTH)
    return word


def unpack(word):
    return [(word >> (index * WIDTH)) & MASK for index in range(NUM_REP)]


class TmrModel:
    """Replica i loads d_rep[i] when en_rep[i], else its own voted value; each voter is the
    bitwise majority of the three replicas. With ASYNC_RESET the replicas clear to RESET_VALUE
    at once when rst_n falls and stay there while it is low; without, reset changes nothing and
    their value is unknown (None) until they first load."""

    def __init__(self):
        self.reps = [RESET_VALUE] * NUM_REP if ASYNC_RESET else [None] * NUM_REP

    def reset(self):
        """rst_n falls."""
        if ASYNC_RESET:
            self.reps = [RESET_VALUE] * NUM_REP

    def voted(self):
        return majority(self.reps)

    def mismatch(self):
        return int(TMR_CTRL == 1 and len(set(self.reps)) > 1)

    def known(self):
        return None not in self.reps

    def clock(self, en_bits, d_values, in_reset=False):
        """A rising edge; in_reset: rst_n low at it."""
        if in_reset and ASYNC_RESET:
            self.reps = [RESET_VALUE] * NUM_REP
            return
        vote = self.voted() if self.known() else None
        self.reps = [d_values[i] if (en_bits >> i) & 1 else vote for i in range(NUM_REP)]


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.model = TmrModel()
        self.rng = random.Random(seed)
        self.cycles = 0
        self.upsets = 0
        self.last_en = 0
        self.last_d = [0] * NUM_REP

    def drive(self, en_bits, d_values):
        """Drive the inputs and remember them: the model clocks what is on the pins."""
        self.last_en, self.last_d = en_bits, list(d_values)
        self.dut.en_rep.value = en_bits
        self.dut.d_rep.value = pack(d_values)

    async def check(self, where):
        await ReadOnly()
        dut = self.dut
        replicas = unpack(int(dut.replica_q.value))
        assert replicas == self.model.reps, f"{where}: replica_q {replicas} expected {self.model.reps}"
        q_rep = unpack(int(dut.q_rep.value))
        expected = [self.model.voted()] * NUM_REP
        assert q_rep == expected, f"{where}: q_rep {q_rep} expected {expected}"
        mismatch = int(dut.mismatch.value)
        assert mismatch == self.model.mismatch(), f"{where}: mismatch {mismatch}"
        # Leave the read-only phase so that the caller may drive again before the next edge.
        await Timer(1, unit="ns")
        return q_rep, mismatch

    async def cycle(self, en_bits, d_values, where, in_reset=False):
        """Drive inputs for one cycle, let the edge happen, update the model and check."""
        self.drive(en_bits, d_values)
        await RisingEdge(self.dut.clk)
        self.model.clock(en_bits, d_values, in_reset)
        self.cycles += 1
        return await self.check(where)

    async def upset(self, replica, bit, en_bits, d_values, where):
        """Flip one bit of one replica just after an edge; check it is outvoted, then healed."""
        dut = self.dut
        await RisingEdge(dut.clk)
        self.model.clock(self.last_en, self.last_d)
        self.cycles += 1
        before = self.model.voted()
        # Flops have taken this edge's values only once the read-write phase is reached.
        await ReadWrite()
        word = int(dut.replica_q.value)
        dut.replica_q.value = word ^ (1 << (replica * WIDTH + bit))
        self.model.reps[replica] ^= 1 << bit
        self.upsets += 1
        self.drive(en_bits, d_values)
        q_rep, mismatch = await self.check(f"{where} upset cycle")
        if TMR_CTRL:
            assert q_rep == [before] * NUM_REP, f"{where}: upset reached q_rep {q_rep}"
            assert mismatch == 1, f"{where}: mismatch low in the upset cycle"
        else:
            assert q_rep == [before ^ (1 << bit)], f"{where}: upset did not reach the single flop"
            assert mismatch == 0, f"{where}: mismatch high without TMR"
        await RisingEdge(dut.clk)
        self.model.clock(en_bits, d_values)
        self.cycles += 1
        await self.check(f"{where} cycle after upset")
        if TMR_CTRL:
            replicas = unpack(int(dut.replica_q.value))
            assert len(set(replicas)) == 1, f"{where}: replica not healed {replicas}"
            assert int(dut.mismatch.value) == 0, f"{where}: mismatch still high after refresh"

    async def random_cycle(self, where, same_data=True, uniform_en=False):
        en_choice = self.rng.random()
        if en_choice < 0.4:
            en_bits = 0
        elif en_choice < 0.8 or uniform_en:
            en_bits = (1 << NUM_REP) - 1
        else:
            en_bits = self.rng.getrandbits(NUM_REP)
        if same_data:
            value = self.rng.getrandbits(WIDTH)
            d_values = [value] * NUM_REP
        else:
            d_values = [self.rng.getrandbits(WIDTH) for _ in range(NUM_REP)]
        await self.cycle(en_bits, d_values, where)


async def start(dut, seed):
    bench = Bench(dut, seed)
    all_en = (1 << NUM_REP) - 1
    if ASYNC_RESET:
        Clock(dut.clk, 20, unit="ns").start()
        dut.rst_n.value = 0
        bench.drive(bench.rng.getrandbits(NUM_REP),
                    [bench.rng.getrandbits(WIDTH) for _ in range(NUM_REP)])
        await Timer(5, unit="ns")
        await bench.check("in reset")
        for _ in range(3):
            await RisingEdge(dut.clk)
            bench.model.clock(bench.last_en, bench.last_d, in_reset=True)
            await bench.check("reset held across an edge")
    else:
        # Unknown from power-up until the first load, which reset does not prevent: every
        # replica loads at the first edge, in reset, then loads or refreshes at every edge.
        bench.drive(all_en, [bench.rng.getrandbits(WIDTH)] * NUM_REP)
        dut.rst_n.value = 0
        Clock(dut.clk, 20, unit="ns").start()
        await RisingEdge(dut.clk)
        bench.model.clock(bench.last_en, bench.last_d, in_reset=True)
        await bench.check("first edge in reset")
        for index in range(3):
            await bench.cycle(bench.rng.choice((0, all_en)), [bench.rng.getrandbits(WIDTH)] * NUM_REP,
                              f"edge {index} in reset", in_reset=True)
    await FallingEdge(dut.clk)
    bench.drive(0, [0] * NUM_REP)
    dut.rst_n.value = 1
    return bench


@cocotb.test()
async def reset_load_hold(dut):
    """Reset value, load with en, hold with en low, asynchronous reset in mid-cycle."""
    bench = await start(dut, 11)
    all_en = (1 << NUM_REP) - 1
    # Hold with en low: the reset value (without reset, the value loaded in reset) stays.
    held = RESET_VALUE if ASYNC_RESET else bench.model.voted()
    for index in range(4):
        await bench.cycle(0, [bench.rng.getrandbits(WIDTH)] * NUM_REP, f"hold reset value {index}")
        assert unpack(int(dut.q_rep.value)) == [held] * NUM_REP, "reset value not held"
    # Load with en, then hold.
    for index in range(20):
        value = bench.rng.getrandbits(WIDTH)
        await bench.cycle(all_en, [value] * NUM_REP, f"load {index}")
        assert unpack(int(dut.q_rep.value)) == [value] * NUM_REP, f"load {index}: value not loaded"
        for hold in range(bench.rng.randrange(0, 3)):
            await bench.cycle(0, [value ^ MASK] * NUM_REP, f"hold {index}.{hold}")
            assert unpack(int(dut.q_rep.value)) == [value] * NUM_REP, f"hold {index}: value lost"
    # Per-replica enables and data: the model follows each replica.
    for index in range(200):
        await bench.random_cycle(f"random {index}", same_data=bench.rng.random() < 0.7)
    # Asynchronous reset in the middle of a cycle clears at once (without reset: holds).
    await bench.cycle(all_en, [RESET_VALUE ^ MASK] * NUM_REP, "load before reset")
    await FallingEdge(dut.clk)
    await Timer(3, unit="ns")
    dut.rst_n.value = 0
    bench.model.reset()
    await Timer(1, unit="ns")
    await bench.check("asynchronous reset")
    await RisingEdge(dut.clk)
    bench.model.clock(bench.last_en, bench.last_d, in_reset=True)
    await bench.check("reset held")
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await bench.cycle(0, [0] * NUM_REP, "after reset")
    dut._log.info("reset/load/hold: %d cycles checked", bench.cycles)


@cocotb.test()
async def single_replica_upsets(dut):
    """A one-bit upset in one replica is outvoted, raises mismatch and is healed next edge."""
    bench = await start(dut, 23)
    all_en = (1 << NUM_REP) - 1
    for index in range(200):
        # Replicas agree before each upset: common enable and data.
        await bench.random_cycle(f"warm-up {index}", uniform_en=True)
        if index % 7:
            continue
        replica = bench.rng.randrange(NUM_REP)
        bit = bench.rng.randrange(WIDTH)
        value = bench.rng.getrandbits(WIDTH)
        # En low in the upset cycle: the refresh from the voter heals the replica.
        await bench.upset(replica, bit, 0, [value] * NUM_REP, f"en low r{replica} b{bit}")
        # En high in the upset cycle: the load overwrites every replica.
        replica = bench.rng.randrange(NUM_REP)
        bit = bench.rng.randrange(WIDTH)
        await bench.upset(replica, bit, all_en, [value] * NUM_REP, f"en high r{replica} b{bit}")
    # Every bit of every replica, en low.
    for replica in range(NUM_REP):
        for bit in range(WIDTH):
            await bench.upset(replica, bit, 0, [0] * NUM_REP, f"sweep r{replica} b{bit}")
    assert bench.upsets >= NUM_REP * WIDTH
    dut._log.info("upsets: %d injected, %d cycles checked", bench.upsets, bench.cycles)


@cocotb.test()
async def reset_assertion_mid_cycle(dut):
    """rst_n falls at several points between two edges, with every replica holding a value
    other than RESET_VALUE and one replica upset in some trials: with a reset, every replica
    clears at once and stays cleared across the edges in reset whatever en_rep and d_rep say;
    without one (ASYNC_RESET 0), the replicas and their voters keep their value until the next
    edge, which loads or refreshes them as in any cycle, and an upset replica is outvoted and
    healed in reset as out of it."""
    bench = await start(dut, 37)
    all_en = (1 << NUM_REP) - 1
    period_ps = 20_000
    trials = 0
    # Fall times after the edge that starts the cycle; the last check before the next edge is
    # 2 ns before it, and each check ends 1 ns after its own time.
    for delay_ps in (1_500, 5_000, 9_999, 10_001, 15_000, 16_900):
        for upset in (False, True):
            value = bench.rng.getrandbits(WIDTH)
            if value == RESET_VALUE:
                value ^= 1
            await bench.cycle(all_en, [value] * NUM_REP, f"load before a reset at {delay_ps} ps")
            edge_ps = get_sim_time("ps") - 1_000
            replica, bit = bench.rng.randrange(NUM_REP), bench.rng.randrange(WIDTH)
            if upset:
                word = int(dut.replica_q.value)
                dut.replica_q.value = word ^ (1 << (replica * WIDTH + bit))
                bench.model.reps[replica] ^= 1 << bit
            # Inputs for the edge in reset: a new value with a random enable.
            next_value = bench.rng.getrandbits(WIDTH)
            en_bits = bench.rng.choice((0, all_en, bench.rng.getrandbits(NUM_REP)))
            bench.drive(en_bits, [next_value] * NUM_REP)
            await Timer(edge_ps + delay_ps - get_sim_time("ps"), unit="ps")
            before = unpack(int(dut.replica_q.value))
            dut.rst_n.value = 0
            bench.model.reset()
            await Timer(1, unit="ps")
            where = f"rst_n falling {delay_ps} ps after the edge{' with an upset' if upset else ''}"
            await bench.check(f"{where}, at once")
            if not ASYNC_RESET:
                assert unpack(int(dut.replica_q.value)) == before, \
                    f"{where}: replicas changed at the assertion"
            # Just before the next edge: nothing has moved since the assertion.
            await Timer(edge_ps + period_ps - 2_000 - get_sim_time("ps"), unit="ps")
            await bench.check(f"{where}, just before the next edge")
            await RisingEdge(dut.clk)
            assert get_sim_time("ps") == edge_ps + period_ps, "missed the edge after the reset"
            bench.model.clock(en_bits, [next_value] * NUM_REP, in_reset=True)
            await bench.check(f"{where}, after the edge in reset")
            if TMR_CTRL and not ASYNC_RESET and en_bits in (0, all_en):
                replicas = unpack(int(dut.replica_q.value))
                assert len(set(replicas)) == 1, f"{where}: replicas not healed in reset {replicas}"
            # A second edge in reset, then release.
            await bench.cycle(all_en, [value] * NUM_REP, f"{where}, second edge in reset",
                              in_reset=True)
            await FallingEdge(dut.clk)
            dut.rst_n.value = 1
            await bench.cycle(0, [0] * NUM_REP, f"{where}, after the release")
            trials += 1
    dut._log.info("reset assertion mid-cycle: %d trials (ASYNC_RESET %d)", trials, ASYNC_RESET)
