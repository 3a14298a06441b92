"""eb_age_arb bench: the capture registers emulated around the arbiter; the grant checked every
cycle against AgeArbiter and, independently, against the capture cycle of every full channel
(oldest first) and the round-robin order among captures of one cycle."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadWrite, RisingEdge, Timer

from evt_builder.eb_model import AgeArbiter

NUM_CH = int(os.environ["NS_NUM_CH"])
TMR_CTRL = int(os.environ["NS_TMR_CTRL"])
ALL = (1 << NUM_CH) - 1


class ArbBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = AgeArbiter(NUM_CH)
        self.valid = [False] * NUM_CH
        self.cap_cycle = [None] * NUM_CH
        self.cycle = 0
        self.grants = []                # (cycle, channel) of every drain
        self.upsets = {}
        self.upset_cycles = set()
        self.tmr_err_cycles = set()

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 1
        await Timer(1, "ns")
        dut.rst_n.value = 0
        for name in ("hit_strobe", "cap_arb_valid_c", "cap_arb_load_c", "pack_all_drain_p"):
            getattr(dut, name).value = 0
        Clock(dut.clk, 20, unit="ns").start()
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        await Timer(1, "ns")
        dut.rst_n.value = 1
        self.model.reset()
        self.valid = [False] * NUM_CH

    def pack_valid(self):
        return sum(1 << ch for ch in range(NUM_CH) if self.valid[ch])

    async def step(self, load_fn, drain_prob=1.0):
        """One cycle: drive the valid bits, check the grant, drain it with drain_prob (status,
        epoch and FIFO-full cycles do not drain), load the channels load_fn picks among those
        empty or drained."""
        dut = self.dut
        dut.cap_arb_valid_c.value = self.pack_valid()
        upsets = self.upsets.pop(self.cycle, [])
        if upsets:
            await ReadWrite()
            self.upset_cycles.add(self.cycle)
        for path, replica, bit in upsets:
            target = getattr(getattr(dut, path), "replica_q")
            width = len(target) // 3
            target.value = int(target.value) ^ (1 << (replica * width + bit))
        await Timer(1, "ns")
        grant = int(dut.arb_pack_grant_c.value)
        channel = int(dut.arb_pack_channel_c.value)
        pick = self.model.pick(self.valid)
        expected = 0 if pick is None else 1 << pick
        assert grant == expected, \
            (f"cycle {self.cycle}: grant {grant:#x}, model {expected:#x}; full "
             f"{self.pack_valid():#x}, capture cycles {self.cap_cycle}, pointer {self.model.rr}")
        if pick is not None:
            assert channel == pick, f"cycle {self.cycle}: channel {channel}, grant {pick}"
            # Independent of the matrix: no full channel captured earlier than the pick.
            oldest = min(self.cap_cycle[ch] for ch in range(NUM_CH) if self.valid[ch])
            assert self.cap_cycle[pick] == oldest, \
                f"cycle {self.cycle}: channel {pick} picked, a capture of cycle {oldest} waits"
        drain = pick if pick is not None and self.rng.random() < drain_prob else None
        free = [ch for ch in range(NUM_CH) if not self.valid[ch] or ch == drain]
        loads = [ch for ch in load_fn(self, free) if ch in free]
        dut.pack_all_drain_p.value = 0 if drain is None else 1 << drain
        dut.cap_arb_load_c.value = sum(1 << ch for ch in loads)
        # The capture registers load on a strobe into an empty or drained register: the
        # strobes the arbiter sees are those loads.
        dut.hit_strobe.value = sum(1 << ch for ch in loads)
        await FallingEdge(dut.clk)
        if int(dut.arb_ring_tmr_err_q.value):
            self.tmr_err_cycles.add(self.cycle)
        self.model.update(self.valid, loads, drain)
        if drain is not None:
            self.valid[drain] = False
            self.grants.append((self.cycle, drain))
        for ch in loads:
            self.valid[ch] = True
            self.cap_cycle[ch] = self.cycle
        await RisingEdge(dut.clk)
        self.cycle += 1


def random_loads(prob):
    return lambda bench, free: [ch for ch in free if bench.rng.random() < prob]


@cocotb.test()
async def test_oldest_first_random(dut):
    """Random capture patterns, light to saturated, with random drain stalls."""
    bench = ArbBench(dut, 41)
    await bench.start()
    for prob, drain_prob, cycles in ((0.05, 1.0, 400), (0.3, 0.6, 600), (0.8, 0.3, 600),
                                     (1.0, 1.0, 300), (0.02, 0.2, 400)):
        for _ in range(cycles):
            await bench.step(random_loads(prob), drain_prob)
    assert len(bench.grants) > 500


@cocotb.test()
async def test_same_cycle_round_robin(dut):
    """Captures of one cycle go out in round-robin order from the pointer, which moves to one
    past the channel of each drain; under saturation every channel is served once per NUM_CH
    grants."""
    bench = ArbBench(dut, 42)
    await bench.start()
    for _ in range(NUM_CH + 2):
        # A lone capture on a random channel moves the pointer past it.
        lone = bench.rng.randrange(NUM_CH)
        await bench.step(lambda b, free: [lone])
        await bench.step(lambda b, free: [])
        assert bench.grants[-1][1] == lone
        # Then a random set captured in one cycle drains in round-robin order.
        chosen = [ch for ch in range(NUM_CH) if bench.rng.random() < 0.6] or [lone]
        await bench.step(lambda b, free: chosen)
        first = len(bench.grants)
        while any(bench.valid):
            await bench.step(lambda b, free: [], drain_prob=0.7)
        order = [ch for _, ch in bench.grants[first:]]
        expected = sorted(chosen, key=lambda ch: (ch - (lone + 1)) % NUM_CH)
        assert order == expected, f"drain order {order}, expected {expected}"
    # Saturation: every drained channel captures again at once.
    start = len(bench.grants)
    await bench.step(lambda b, free: free)
    for _ in range(20 * NUM_CH):
        await bench.step(lambda b, free: free)
    served = [ch for _, ch in bench.grants[start:]]
    for index in range(0, len(served) - NUM_CH, NUM_CH):
        window = served[index:index + NUM_CH]
        assert sorted(window) == list(range(NUM_CH)), f"unfair window {window}"


@cocotb.test()
async def test_no_candidate_fallback(dut):
    """A matrix with no candidate among the full channels but the granted one (a cycle of
    'older', which takes upsets in two replicas, loaded here in all three): once the granted
    channel is drained the pick falls back to round robin among all of them, so the arbiter
    cannot hang."""
    bench = ArbBench(dut, 43)
    assert NUM_CH >= 4, "needs a granted channel and three more"
    await bench.start()
    quad = [0, 1, 2, 3]
    await bench.step(lambda b, free: quad, drain_prob=0.0)
    # Channel 0, granted from the captures of one cycle, stays older than the others, which
    # form a cycle.
    for (i, j) in ((0, 1), (0, 2), (0, 3), (1, 2), (2, 3), (3, 1)):
        bench.model.older[i][j] = True
    bits = bench.model.matrix_bits()
    replicas = 3 if TMR_CTRL else 1
    width = NUM_CH * (NUM_CH - 1)
    await ReadWrite()
    dut.u_age_tmr.replica_q.value = sum(bits << (k * width) for k in range(replicas))
    rest = [valid and ch != 0 for ch, valid in enumerate(bench.valid)]
    assert not bench.model.candidates(rest)
    while any(bench.valid):
        await bench.step(lambda b, free: [])
    assert [ch for _, ch in bench.grants[-4:]] == [0, 1, 2, 3], bench.grants[-4:]


@cocotb.test()
async def test_replica_upsets(dut):
    """One upset in one replica of every matrix, pointer and pick-register bit under random
    traffic: the grant is unchanged and tmr_err rises."""
    bench = ArbBench(dut, 44)
    assert TMR_CTRL, "this test needs TMR_CTRL = 1"
    await bench.start()
    upsets = [("u_age_tmr", bit) for bit in range(NUM_CH * (NUM_CH - 1))]
    upsets += [("u_rr_tmr", bit) for bit in range(max(1, (NUM_CH - 1).bit_length()))]
    upsets += [("u_pick_tmr", bit) for bit in range(1 + max(1, (NUM_CH - 1).bit_length()))]
    bench.rng.shuffle(upsets)
    for index, (path, bit) in enumerate(upsets):
        bench.upsets[bench.cycle + 2 + 3 * index] = [(path, bench.rng.randrange(3), bit)]
    for _ in range(3 * len(upsets) + 10):
        await bench.step(random_loads(0.3), 0.7)
    # The disagreement flag follows each upset in its cycle or the next, and only then.
    for cycle in bench.upset_cycles:
        assert {cycle, cycle + 1} & bench.tmr_err_cycles, f"no tmr_err after the upset at {cycle}"
    stray = {c for c in bench.tmr_err_cycles
             if c not in bench.upset_cycles and c - 1 not in bench.upset_cycles}
    assert not stray, f"tmr_err without an upset in cycles {sorted(stray)[:5]}"
