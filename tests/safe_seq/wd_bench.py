"""safe_seq bench: drives the pins, forces upsets into single replicas and compares every output
with the model in every cycle.

Inputs are driven just after each rising edge, upsets deposited into replicas in the same time
step, and outputs sampled at the falling edge, where the model predicts them.
"""

import copy
import json
import os
import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadWrite, RisingEdge, Timer
from cocotb.utils import get_sim_steps, get_sim_time

from safe_seq import wd_model
from safe_seq.wd_model import Inputs, Params, SafeSeqModel

CLOCK_PERIOD_NS = 20


def build_params():
    """Parameters of the build under test, as the pytest file passed them."""
    return Params.from_dict(json.loads(os.environ.get("NS_WD_PARAMS", "{}")))


_clock = {"task": None}


async def start_clock(dut):
    """One clock per simulation, started on the period grid counted from time 0, so that no
    period is short across the boundary between two cocotb tests."""
    task = _clock["task"]
    if task is not None and not task.done():
        return
    period = get_sim_steps(CLOCK_PERIOD_NS, "ns")
    wait = (-get_sim_time("step")) % period
    if wait:
        await Timer(wait, "step")
    _clock["task"] = Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start()


class Mismatch(AssertionError):
    pass


def hier(dut, path):
    """The handle of a dotted instance path below dut; name[index] selects a generate index."""
    obj = dut
    for part in path.split("."):
        if "[" in part:
            name, index = part[:-1].split("[")
            obj = getattr(obj, name)[int(index)]
        else:
            obj = getattr(obj, part)
    return obj


class Bench:
    """One bench per cocotb test. Static inputs (times, enables, classes) live in self.config,
    per-cycle strobes come from self.queue (one dict of pins per cycle) or, when it is empty,
    from self.traffic (a callable returning a dict, or None for idle)."""

    def __init__(self, dut, seed, params=None):
        self.dut = dut
        self.params = params or build_params()
        self.model = SafeSeqModel(self.params)
        self.rng = random.Random(seed)
        self.cycle = 0
        self.rst_n = 0
        self.reset_pending = False
        self.config = wd_model.default_config(self.params)
        self.queue = deque()
        self.traffic = None
        self.upsets = {}                # cycle -> [(register path, replica, bit)]
        self.loads = {}                 # cycle -> [(register path, value for every replica)]
        self.late_loads = {}            # cycle -> [(ns after the edge, register path, value)]
        self.shadow = None              # model copy that sees no upset, see start_shadow()
        self.shadow_compared = 0
        self.compared = 0
        self.upsets_done = 0
        self.history = deque(maxlen=8)  # (cycle, pins, outputs) of the last cycles, for messages
        self.last = None                # outputs of the last cycle
        self.last_pins = None
        self.in_handles = {name: getattr(dut, name) for name in wd_model.INPUT_NAMES}
        self.out_handles = {name: getattr(dut, name) for name in wd_model.OUTPUT_NAMES}
        self.listeners = []             # callables (bench, pins, outputs) after each compare
        self.record = None              # a list to append (cycle, pins, outputs) to, if set
        self.driven = {}                # the value last written to each input

    # ------------------------------------------------------------------ control
    async def start(self, reset_cycles=3):
        """A real falling edge of rst_n, clock running, outputs compared from the first cycle in
        reset on; rst_n released synchronously after reset_cycles cycles."""
        self.in_handles["rst_n"].value = 1
        await Timer(1, "ns")
        self.in_handles["rst_n"].value = 0
        self.rst_n = 0
        for name, value in self.idle_pins().items():
            self.in_handles[name].value = value
        self.driven = dict(self.idle_pins(), rst_n=0)
        await start_clock(self.dut)
        await self.reset(reset_cycles)

    async def reset(self, cycles):
        """rst_n low for cycles cycles (from the next rising edge), then released."""
        self.rst_n = 0
        self.queue.clear()
        for _ in range(cycles):
            await self.step()
        self.rst_n = 1

    def reset_after_sample(self):
        """rst_n falls in the second half of the next cycle, after its outputs were compared; it
        stays low until the next reset() releases it."""
        self.reset_pending = True

    def idle_pins(self):
        return dict(self.config, **wd_model.idle_strobes(self.params))

    def push(self, *cycles):
        """Queue strobes: one dict of pins per cycle (None or {} for an idle cycle)."""
        for pins in cycles:
            self.queue.append(pins or {})

    # ------------------------------------------------------------------ upsets
    def upset_at(self, cycle, path, replica, bit):
        """Flip one bit of one replica of the ns_tmr_reg at path for the whole of that cycle
        (voter refresh heals it at the edge that ends it)."""
        self.upsets.setdefault(cycle, []).append((path, replica, bit))

    def upset_next(self, path, replica, bit):
        self.upset_at(self.cycle + 1, path, replica, bit)

    def load_at(self, cycle, path, value):
        """Write value into every replica of the ns_tmr_reg at path in that cycle: a state the
        block cannot reach by itself (an illegal state, a counter near its end)."""
        self.loads.setdefault(cycle, []).append((path, value))

    def load_between_edges(self, cycle, path, value, after_ns):
        """As load_at, but after_ns after the rising edge that starts the cycle, before its
        outputs are sampled: a register that changes between two clock edges."""
        assert 0 < after_ns < CLOCK_PERIOD_NS // 2, "a late load lands before the sample point"
        self.late_loads.setdefault(cycle, []).append((after_ns, path, value))

    def replica_handle(self, path):
        return hier(self.dut, path + ".replica_q")

    def load_replicas(self, path, value):
        """value into every replica of the register at path, now; returns (handle, written)."""
        handle = self.replica_handle(path)
        width = len(handle) // self.params.num_rep
        whole = sum(value << (replica * width) for replica in range(self.params.num_rep))
        self.model.load(path, value)
        return handle, whole

    async def settle(self):
        """Waits after the rising edge until the flops hold their new values, so that an upset
        starts from them: in the RTL that is the same time step."""
        await ReadWrite()

    def register_width(self, path):
        return len(self.replica_handle(path)) // self.params.num_rep

    # ------------------------------------------------------------------ one cycle
    def drive(self, pins):
        """Writes the pins that change: most hold their value for many cycles."""
        for name, value in pins.items():
            if self.driven.get(name) != value:
                self.in_handles[name].value = value
                self.driven[name] = value

    async def step(self, pins=None):
        """One clock cycle: drive, upset, sample, compare. Returns the outputs."""
        dut = self.dut
        await RisingEdge(dut.clk)
        self.cycle += 1
        if pins is None:
            if self.queue:
                pins = self.queue.popleft()
            elif self.traffic is not None and self.rst_n:
                pins = self.traffic(self) or {}
            else:
                pins = {}
        pins = dict(self.idle_pins(), **pins)
        self.drive(dict(pins, rst_n=self.rst_n))

        upsets = self.upsets.pop(self.cycle, [])
        loads = self.loads.pop(self.cycle, [])
        if not self.rst_n:
            upsets, loads = [], []      # reset holds the replicas
        landed = []
        if upsets or loads:
            await self.settle()
            writes = {}
            for path, value in loads:
                writes[path] = list(self.load_replicas(path, value))
            for path, replica, bit in upsets:
                handle = self.replica_handle(path)
                width = len(handle) // self.params.num_rep
                assert bit < width, f"{path}: bit {bit} beyond its width {width}"
                entry = writes.setdefault(path, [handle, int(handle.value)])
                entry[1] ^= 1 << (replica * width + bit)
                self.model.flip(path, replica, bit)
                self.upsets_done += 1
            for handle, value in writes.values():
                handle.value = value
                landed.append((handle, value))
        late = sorted(self.late_loads.pop(self.cycle, []), key=lambda load: load[0])
        elapsed_ns = 0
        for after_ns, path, value in late if self.rst_n else []:
            if after_ns > elapsed_ns:
                await Timer(after_ns - elapsed_ns, "ns")
                elapsed_ns = after_ns
            handle, whole = self.load_replicas(path, value)
            handle.value = whole
            landed.append((handle, whole))

        await FallingEdge(dut.clk)
        for handle, value in landed:
            assert int(handle.value) == value, "replica write did not land"
        got = {name: int(handle.value) for name, handle in self.out_handles.items()}
        inputs = Inputs(rst_n=self.rst_n, **pins)
        expected = self.model.cycle(inputs, reset_after_sample=self.reset_pending)
        self.compare(got, expected, pins)
        if self.shadow is not None:
            self.compare_shadow(got, inputs)
        self.history.append((self.cycle, pins, got))
        self.last, self.last_pins = got, pins
        if self.record is not None:
            self.record.append((self.cycle, pins, got))
        for listener in self.listeners:
            listener(self, pins, got)
        if self.reset_pending:
            self.reset_pending = False
            await Timer(CLOCK_PERIOD_NS // 4, "ns")
            self.in_handles["rst_n"].value = 0
            self.driven["rst_n"] = 0
            self.rst_n = 0
            self.queue.clear()
        return got

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, predicate, limit, what):
        """Steps until predicate(outputs) holds; fails after limit cycles (the bench's cycle
        watchdog)."""
        for _ in range(limit):
            got = await self.step()
            if predicate(got):
                return got
        raise AssertionError(f"cycle {self.cycle}: {what} not reached within {limit} cycles")

    # ------------------------------------------------------------------ comparison
    def start_shadow(self):
        """From now on also run a copy of the model that sees no upset: every output must equal
        that copy's, except the replica-disagreement flag, which an upset is allowed to raise."""
        self.shadow = copy.deepcopy(self.model)

    def compare_shadow(self, got, inputs):
        expected = self.shadow.cycle(inputs, reset_after_sample=self.reset_pending)
        self.shadow_compared += 1
        wrong = [f"{name} {got[name]:#x}, without the upset {expected[name]:#x}"
                 for name in wd_model.OUTPUT_NAMES
                 if name not in wd_model.UPSET_FLAG_OUTPUTS and got[name] != expected[name]]
        if wrong:
            raise Mismatch(f"cycle {self.cycle}: an upset changed an output: " + "; ".join(wrong))

    def compare(self, got, expected, pins):
        self.compared += 1
        wrong = [name for name in wd_model.OUTPUT_NAMES if got[name] != expected[name]]
        if not wrong:
            return
        lines = [f"cycle {self.cycle} rst_n {self.rst_n} model state {self.model.describe()}",
                 f"  pins {self.strobe_text(pins)}"]
        lines += [f"  {name} {got[name]:#x} expected {expected[name]:#x}" for name in wrong]
        lines.append("  last cycles (cycle, strobes, outputs):")
        for cycle, old_pins, old_got in self.history:
            lines.append(f"    {cycle} {self.strobe_text(old_pins)} {old_got}")
        raise Mismatch("\n".join(lines))

    def strobe_text(self, pins):
        """The pins that differ from the static configuration."""
        return {name: value for name, value in pins.items() if self.config.get(name) != value}
