"""Helpers shared by the blocks' cocotb benches: the clock on its period grid, reset from time 0,
running a bench cycle by cycle, signals by hierarchical name, single-bit upsets deposited into
flops, and the value of a gate-level output that may hold unknown bits."""

from cocotb.clock import Clock
from cocotb.triggers import Timer
from cocotb.utils import get_sim_steps, get_sim_time

# Stands for an unknown bit in a sampled output: it equals no value a model predicts, so a
# bench's comparison fails wherever the output is compared.
UNKNOWN = -1

# The clock task of the running simulation; the runner ends it with each cocotb test.
_clock = {"task": None}


def clock_running():
    task = _clock["task"]
    return task is not None and not task.done()


async def start_clock(dut, period_ns):
    """Start dut.clk unless it already runs in this cocotb test. A new clock starts high on the
    period grid counted from time 0, so that no period, not even across the boundary between
    two tests, is shorter than period_ns."""
    if clock_running():
        return
    period = get_sim_steps(period_ns, "ns")
    wait = (-get_sim_time("step")) % period
    if wait:
        await Timer(wait, "step")
    _clock["task"] = Clock(dut.clk, period_ns, unit="ns").start()


async def drive_reset_low(rst_n):
    """rst_n low. Before the clock first runs, through a real falling edge from high, whatever
    rst_n's random initial value: otherwise the flops could keep random values until the first
    clock edge."""
    if not clock_running():
        rst_n.value = 1
        await Timer(1, "ns")
    rst_n.value = 0


class CycleRunner:
    """Cycle loops and handles for a bench with self.dut and an async one_cycle() that runs one
    clock cycle."""

    async def run(self, cycles):
        for _ in range(cycles):
            await self.one_cycle()

    async def run_until(self, predicate, limit):
        """Run until predicate() holds after a cycle; fail after limit cycles."""
        for _ in range(limit):
            await self.one_cycle()
            if predicate():
                return
        raise AssertionError(f"condition not reached within {limit} cycles")

    async def reset(self, cycles):
        """self.rst_n, which one_cycle() drives, low for cycles cycles, then high."""
        self.rst_n = 0
        await self.run(cycles)
        self.rst_n = 1

    def handle(self, path):
        """The signal at path below the top ("u_unit.u_reg.replica_q")."""
        obj = self.dut
        for part in path.split("."):
            obj = getattr(obj, part)
        return obj


def flip_bit(target, bit):
    """Deposit target's value with bit flipped, as an upset just after a clock edge does; the
    flop keeps it until it next loads. Returns (target, value) for check_landed()."""
    value = int(target.value) ^ (1 << bit)
    target.value = value
    return target, value


def replica_bit(target, num_replicas, replica, bit):
    """Index in target, a packed register of num_replicas replicas, of bit of replica."""
    return replica * (len(target) // num_replicas) + bit


def check_landed(flipped, what):
    """Every deposit of flipped [(target, value)] still holds: the simulator took it."""
    for target, value in flipped:
        assert int(target.value) == value, f"{what} did not land"


class Resolved:
    """An output handle whose value is its integer, or UNKNOWN if any bit is X or Z."""

    def __init__(self, handle):
        self.handle = handle

    @property
    def value(self):
        value = self.handle.value
        return int(value) if value.is_resolvable else UNKNOWN


def unknown_outputs(dut, names):
    """{name: value as text} of each output among names with an X or Z bit."""
    return {name: str(getattr(dut, name).value) for name in names
            if not getattr(dut, name).value.is_resolvable}
