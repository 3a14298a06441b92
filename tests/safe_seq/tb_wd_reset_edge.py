"""safe_seq reset asserted between two clock edges in ENTRY_RESET and in LATCHED, where ctrl_rst_n
is low: probed all through each cycle, ctrl_rst_n stays low from the assertion, through reset and
cycle 0, and rises only at the rising edge of clk that ends cycle 0; readout_en, hv_en and warn
take their reset values at the assertion. Expected values come from the model and from the
specification's reset values and output table."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer, ValueChange
from cocotb.utils import get_sim_time

from safe_seq.wd_bench import CLOCK_PERIOD_NS, Bench
from safe_seq.wd_model import ST_ENTRY_RESET, ST_LATCHED, ST_RUN, ST_SAFE, STATE_NAMES, Inputs
from safe_seq.wd_stim import exit_cmd, until_state

SEED = 59
PERIOD_PS = CLOCK_PERIOD_NS * 1000
# Where in the 20 ns cycle rst_n falls, after the rising edge that starts it: just after that
# edge, in the high phase, at the falling edge, in the low phase and just before the next edge.
ASSERT_AT_PS = (1000, 4000, 8000, 10000, 13000, 17000, 19500)
# When the reset controller releases rst_n after a rising edge: in the edge's own time step, or
# a clock-to-output delay later.
RELEASE_AT_PS = (0, 1000, 3000)
# Probe grid: every 500 ps, a quarter of a nanosecond off the whole and half nanoseconds at
# which the clock and rst_n change, so that every probe falls between two events.
PROBE_STEP_PS = 500
PROBE_PHASE_PS = 250
CONTROLS = ("hv_en", "readout_en", "ctrl_rst_n", "warn")
# The specification's reset values ("Ports", "Reset") and the output table's rows.
RESET_CONTROLS = dict(hv_en=0, readout_en=1, ctrl_rst_n=0, warn=0)
RUN_CONTROLS = dict(hv_en=0, readout_en=1, ctrl_rst_n=1, warn=0)
HELD_CONTROLS = dict(hv_en=0, readout_en=0, ctrl_rst_n=0, warn=0)   # ENTRY_RESET and LATCHED
# Cycles after cycle 0 that a trial still probes.
AFTER_CYCLES = 2


def now_ps():
    return get_sim_time("ps")


def controls(outputs):
    return {name: outputs[name] for name in CONTROLS}


class ControlProbe:
    """Samples the four registered outputs and rst_n at every point of the probe grid (in
    ReadOnly, after the time step has settled), and logs every change of ctrl_rst_n and every
    rising edge of clk with its time. expected: the four outputs specified (and given by the
    model) at this point, or None where nothing is checked."""

    def __init__(self, dut):
        self.dut = dut
        self.handles = {name: getattr(dut, name) for name in CONTROLS}
        self.expected = None
        self.where = ""
        self.samples = 0
        self.failures = []
        self.changes = []               # (time in ps, new value, rst_n, clk)
        self.clock_edges = set()
        self.tasks = []

    def start(self):
        self.tasks = [cocotb.start_soon(self.grid()), cocotb.start_soon(self.watch_reset_pin()),
                      cocotb.start_soon(self.watch_clock())]

    def stop(self):
        for task in self.tasks:
            task.cancel()

    def read(self):
        return {name: int(handle.value) for name, handle in self.handles.items()}

    async def grid(self):
        wait = (PROBE_PHASE_PS - now_ps()) % PROBE_STEP_PS
        await Timer(wait or PROBE_STEP_PS, "ps")
        while True:
            await ReadOnly()
            if self.expected is not None:
                self.samples += 1
                got = self.read()
                rst_n = int(self.dut.rst_n.value)
                if got != self.expected:
                    self.failures.append(f"{self.where}, t={now_ps() / 1000:.3f} ns: outputs "
                                         f"{got}, expected {self.expected}")
                elif not rst_n and got["ctrl_rst_n"]:
                    self.failures.append(f"{self.where}, t={now_ps() / 1000:.3f} ns: ctrl_rst_n "
                                         "high while rst_n is low")
            await Timer(PROBE_STEP_PS, "ps")

    async def watch_reset_pin(self):
        while True:
            await ValueChange(self.dut.ctrl_rst_n)
            self.changes.append((now_ps(), int(self.dut.ctrl_rst_n.value),
                                 int(self.dut.rst_n.value), int(self.dut.clk.value)))

    async def watch_clock(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.clock_edges.add(now_ps())


async def expect_now(probe, where, specified, model_outputs):
    """The four outputs at this time step, once it has settled, against the specification's
    values, which the model's must equal; from here on the probe expects them."""
    await ReadOnly()
    got = probe.read()
    assert got == specified, f"{where}, t={now_ps() / 1000:.3f} ns: outputs {got}, specified " \
        f"{specified}"
    assert controls(model_outputs) == specified, \
        f"{where}: the model gives {controls(model_outputs)}, specified {specified}"
    probe.expected, probe.where = specified, where


async def reset_between_edges(bench, probe, assert_at_ps, edges_in_reset, release_at_ps):
    """The coming cycle is in ENTRY_RESET or LATCHED (the model's next state). rst_n falls
    assert_at_ps after the rising edge that starts it, stays low over edges_in_reset rising
    edges and is released release_at_ps after the last of them; cycle 0 follows, then
    AFTER_CYCLES cycles. Returns after the falling edge of the last, the model and the bench
    in step for the bench's next cycle."""
    dut, model = bench.dut, bench.model
    state = model.state
    name = f"{STATE_NAMES[state]}, rst_n low {assert_at_ps / 1000:g} ns after an edge for " \
        f"{edges_in_reset} edges, released {release_at_ps / 1000:g} ns after the last"
    idle = bench.idle_pins()
    await RisingEdge(dut.clk)
    start_ps = now_ps()
    bench.drive(dict(idle, rst_n=1))
    await expect_now(probe, f"{name}: before the assertion", HELD_CONTROLS, model.outputs())

    await Timer(assert_at_ps, "ps")
    bench.drive(dict(idle, rst_n=0))
    bench.rst_n = 0
    assert_ps = now_ps()
    await expect_now(probe, f"{name}: from the assertion", RESET_CONTROLS,
                     model.cycle(Inputs(rst_n=0, **idle)))

    for edge in range(edges_in_reset):
        await RisingEdge(dut.clk)
        last = edge + 1 == edges_in_reset
        outputs = model.outputs() if last else model.cycle(Inputs(rst_n=0, **idle))
        # A release in the edge's own time step comes before the settled values are read.
        if not last or release_at_ps:
            await expect_now(probe, f"{name}: reset, edge {edge + 1}", RESET_CONTROLS, outputs)
    if release_at_ps:
        await Timer(release_at_ps, "ps")
    bench.drive(dict(idle, rst_n=1))
    bench.rst_n = 1
    await expect_now(probe, f"{name}: cycle 0", RESET_CONTROLS,
                     model.cycle(Inputs(rst_n=1, **idle)))

    await RisingEdge(dut.clk)
    rise_ps = now_ps()
    for cycle in range(1, AFTER_CYCLES + 1):
        if cycle > 1:
            await RisingEdge(dut.clk)
        assert model.state == ST_RUN, f"{name}: the model in {STATE_NAMES[model.state]}"
        await expect_now(probe, f"{name}: cycle {cycle}", RUN_CONTROLS,
                         model.cycle(Inputs(rst_n=1, **idle)))
    await FallingEdge(dut.clk)
    probe.expected = None
    bench.cycle += edges_in_reset + 1 + AFTER_CYCLES

    # Every change of ctrl_rst_n after the edge that started the trial's cycle (the edge that
    # enters ENTRY_RESET takes it low): one rise, at the rising edge that ends cycle 0, with
    # rst_n high; no change at the assertion or anywhere else.
    changes = [change for change in probe.changes if change[0] > start_ps]
    assert probe.failures == [], "; ".join(probe.failures[:4])
    assert len(changes) == 1, f"{name}: ctrl_rst_n changes (ns, value, rst_n, clk) " + \
        str([(t / 1000, v, r, c) for t, v, r, c in changes]) + \
        f"; specified: one rise, at {rise_ps / 1000} ns"
    time_ps, value, rst_n, clk = changes[0]
    assert (time_ps, value, rst_n, clk) == (rise_ps, 1, 1, 1) and time_ps in probe.clock_edges, \
        f"{name}: ctrl_rst_n went to {value} at {time_ps / 1000} ns with rst_n {rst_n}, clk " \
        f"{clk}; specified: a rise at the edge at {rise_ps / 1000} ns"
    assert assert_ps - start_ps == assert_at_ps and assert_ps not in probe.clock_edges
    return name


async def into(bench, state):
    """From RUN into ENTRY_RESET (one fault pulse) or LATCHED (REPEAT_LIMIT episodes, an exit
    command between them): the model's next state is state."""
    prm, model = bench.params, bench.model
    assert model.state == ST_RUN and model.repeat == 0
    episodes = 1 if state == ST_ENTRY_RESET else prm.repeat_limit
    for episode in range(episodes):
        await bench.step(dict(fault_in=1))
        last = episode + 1 == episodes
        await until_state(bench, (state,) if last else (ST_SAFE,))
        if not last:
            await bench.step(exit_cmd(prm))
    assert model.state == state


@cocotb.test()
async def reset_between_edges_in_reset_states(dut):
    """Warning, ramp-down and reset times 0, every fault input watched and recoverable: in
    ENTRY_RESET and in LATCHED, rst_n falls at seven points of the cycle, is held over one to
    three edges and released at three delays after an edge; the four registered outputs are
    probed every 500 ps and at every edge, and every change of ctrl_rst_n is logged."""
    bench = Bench(dut, SEED)
    prm = bench.params
    bench.config.update(warn_ticks=0, ramp_ticks=0, reset_ticks=0, fault_en=prm.fault_mask,
                        fault_fatal=0)
    await bench.start()
    probe = ControlProbe(dut)
    probe.start()
    trials = []
    for state in (ST_ENTRY_RESET, ST_LATCHED):
        for index, assert_at_ps in enumerate(ASSERT_AT_PS):
            await into(bench, state)
            if state == ST_LATCHED:
                for _ in range(bench.rng.randrange(3)):   # a later cycle of LATCHED
                    await bench.step()
                assert bench.model.state == ST_LATCHED
            edges = 1 + index % 3
            release = RELEASE_AT_PS[(index + len(trials)) % len(RELEASE_AT_PS)]
            trials.append(await reset_between_edges(bench, probe, assert_at_ps, edges, release))
            for _ in range(2):
                await bench.step()
    probe.stop()
    assert len(trials) == 2 * len(ASSERT_AT_PS)
    minimum = len(trials) * (PERIOD_PS // PROBE_STEP_PS) * (AFTER_CYCLES + 2)
    assert probe.samples >= minimum, f"{probe.samples} probes, at least {minimum} expected"
    dut._log.info("reset between edges: %d trials, %d probes, %d cycles compared", len(trials),
                  probe.samples, bench.compared)
