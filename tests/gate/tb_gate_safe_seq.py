"""Gate-level tests of safe_seq's netlist in Icarus with the sky130hd cell models.

From unknown values through reset: every output known and at its reset value (high voltage off,
readout on, the controller held in reset, no warning, state RUN, causes and counts zero), through
cycle 0 after release; from cycle 1 the controller released. Then one
top-level test against the model, every output compared in every cycle: key alternation, every
fault input recoverable and not, several causes in one cycle, the software request, the safe
entry and its exit, the high-voltage command, the repeat latch and the ground command, cause
clears, a timeout and a ramp-down at one tick of the default prescaler, single-replica upsets
of every replica bit forced on the replica nets, resets in operation and random traffic."""

import random

import cocotb
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from safe_seq.wd_bench import Bench, build_params, start_clock
from safe_seq.wd_model import (CAUSE_FAULT_BASE, OUTPUT_NAMES, ST_ENTRY_RAMP, ST_ENTRY_RESET,
                               ST_LATCHED, ST_RUN, ST_SAFE, ST_WARN, Inputs, SafeSeqModel,
                               idle_strobes)
from safe_seq.wd_stim import (STRAY_KEYS, RandomTraffic, back_to_run, cmd, enter, exit_cmd,
                              fresh_run, good_kick, ground_cmd, hv_cmd, kick, until_state)

# Every output is decoded from voted flops: the high-voltage and readout enables, the
# controller reset and the warning are the control outputs; none is left out.
CONTROL_OUTPUTS = OUTPUT_NAMES
# The specification's reset values ("Ports", "Reset"), held through reset and cycle 0, the first
# cycle with rst_n high; the edge ending cycle 0 loads RUN's row, which releases the controller.
RESET_OUTPUTS = dict(hv_en=0, readout_en=1, ctrl_rst_n=0, warn=0, seq_state=ST_RUN,
                     repeat_count=0, first_cause=0, last_cause=0, cause_seen=0, fault_count=0)
RUN_OUTPUTS = dict(RESET_OUTPUTS, ctrl_rst_n=1)
RESET_CYCLES = 4
RUN_CYCLES = 16
NUM_RANDOM = 2000
# After a rising edge, the time by which every flop output and the voters behind it have
# settled in the unit-delay netlist; replica upsets are forced then.
SETTLE_NS = 3

# Stands for an unknown bit in a sampled output: it equals no value the model predicts, so the
# bench's comparison fails wherever the output is compared.
UNKNOWN = -1


class Resolved:
    """An output handle whose value is its integer, or UNKNOWN if any bit is X or Z."""

    def __init__(self, handle):
        self.handle = handle

    @property
    def value(self):
        value = self.handle.value
        return int(value) if value.is_resolvable else UNKNOWN


def unknown_controls(dut):
    return {name: str(getattr(dut, name).value) for name in CONTROL_OUTPUTS
            if not getattr(dut, name).value.is_resolvable}


def check_port_widths(dut, prm):
    """The netlist's ports match the parameters the model runs with."""
    widths = {"kick_key": 16, "cmd_key": 16, "timeout_ticks": prm.time_w,
              "fault_in": prm.num_fault, "seq_state": 3, "repeat_count": prm.repeat_w,
              "cause_seen": prm.num_cause, "fault_count": prm.count_w, "first_cause": 5}
    wrong = {name: (len(getattr(dut, name)), width) for name, width in widths.items()
             if len(getattr(dut, name)) != width}
    assert not wrong, f"netlist port widths (netlist, expected): {wrong}"


@cocotb.test()
async def gate_reset_from_x(dut):
    """Every flop starts unknown. rst_n is held low from time zero with every other input driven
    (kicks, faults, requests and commands among them): the asynchronous reset makes every output
    known before the first clock edge, at its reset value, and they stay so through reset and
    cycle 0. Released with the strobes idle, every output stays known and equal to the model's
    in every cycle after, ctrl_rst_n high from cycle 1."""
    prm = build_params()
    check_port_widths(dut, prm)
    assert unknown_controls(dut), "outputs were already known before reset: nothing started from X"
    rng = random.Random(9)
    model = SafeSeqModel(prm)
    config = dict(win_open_ticks=0, timeout_ticks=prm.time_max, warn_ticks=0, ramp_ticks=0,
                  reset_ticks=0, fault_en=prm.fault_mask, fault_fatal=0)

    def drive(rst_n, strobes):
        pins = dict(config, **strobes)
        dut.rst_n.value = rst_n
        for name, value in pins.items():
            getattr(dut, name).value = value
        return Inputs(rst_n=rst_n, **pins)

    def random_strobes():
        return dict(kick=rng.getrandbits(1), kick_key=rng.choice(prm.keys()),
                    fault_in=rng.getrandbits(prm.num_fault), safe_req=rng.getrandbits(1),
                    cmd_key=rng.choice(prm.keys()), cmd_exit=rng.getrandbits(1),
                    cmd_hv_on=rng.getrandbits(1), cmd_ground=rng.getrandbits(1),
                    cause_clr=rng.getrandbits(1))

    def check(label, inputs, specified):
        unknown = unknown_controls(dut)
        assert not unknown, f"{label}: outputs unknown: {unknown}"
        got = {name: int(getattr(dut, name).value) for name in CONTROL_OUTPUTS}
        want = model.cycle(inputs)
        assert got == want, f"{label}: outputs {got}, model {want}"
        assert got == specified, f"{label}: outputs {got}, specified {specified}"

    inputs = drive(0, random_strobes())
    await Timer(5, "ns")
    check("rst_n low, before the first clock edge", inputs, RESET_OUTPUTS)
    inputs = drive(0, dict(random_strobes(), kick=1, cmd_hv_on=1, cmd_key=prm.hv_key))
    await Timer(5, "ns")
    check("rst_n low, before the first clock edge, HV command", inputs, RESET_OUTPUTS)
    await start_clock(dut)
    for cycle in range(RESET_CYCLES):
        await RisingEdge(dut.clk)
        inputs = drive(0, random_strobes())
        await FallingEdge(dut.clk)
        check(f"reset cycle {cycle}", inputs, RESET_OUTPUTS)
    # Synchronous release, just after a rising edge: the cycle it starts is cycle 0. Strobes
    # idle, so nothing leaves RUN: the reset values in cycle 0, RUN's row from cycle 1.
    for cycle in range(RUN_CYCLES + 1):
        await RisingEdge(dut.clk)
        inputs = drive(1, idle_strobes(prm))
        await FallingEdge(dut.clk)
        check(f"cycle {cycle} after release", inputs, RESET_OUTPUTS if cycle == 0 else RUN_OUTPUTS)
    dut._log.info("gate reset from X: %d outputs known before the first edge, through %d reset "
                  "cycles and %d cycles after release", len(CONTROL_OUTPUTS), RESET_CYCLES,
                  RUN_CYCLES + 1)


class ReplicaBits:
    """One TMR register's replicas in the netlist, where each replica bit is a net of its own
    (replica r, bit b is replica_q[r * width + b]). Written as a whole as the bench writes the
    RTL's replica_q: the changed bits are forced for the rest of the cycle, which the voters see,
    and released after the next rising edge, where voter refresh has loaded every replica flop
    with the voted value."""

    RELEASE_DELAY_PS = 500

    def __init__(self, dut, path, width, num_rep):
        self.dut = dut
        self.width = width * num_rep
        self.bits = {index: dut[f"\\{path}.replica_q[{index}] "] for index in range(self.width)}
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
        self.widths = dict(self.params.registers())

    async def settle(self):
        # The cell models' unit delay: the flops' outputs change 1 ns after the edge.
        await Timer(SETTLE_NS, "ns")

    def replica_handle(self, path):
        if path not in self.replicas:
            self.replicas[path] = ReplicaBits(self.dut, path, self.widths[path],
                                              self.params.num_rep)
        return self.replicas[path]


async def fault_episode(bench, vector, fatal):
    """A fault in RUN answered by a good kick in WARN: RUN again unless non-recoverable."""
    prm, model = bench.params, bench.model
    bench.config["fault_fatal"] = vector if fatal else 0
    await bench.step(dict(fault_in=vector))
    assert model.state == ST_WARN
    await bench.step(kick(model.expected_key))
    assert model.state == (ST_ENTRY_RAMP if fatal else ST_RUN)
    bench.config["fault_fatal"] = 0
    if fatal:
        await until_state(bench, (ST_SAFE,))
        for key in (prm.hv_key, prm.ground_key, STRAY_KEYS[0]):
            await bench.step(cmd("exit", key))
        assert model.state == ST_SAFE
        await bench.step(exit_cmd(prm))
        assert model.state == ST_RUN


@cocotb.test()
async def gate_top_level(dut):
    """One top-level test against the model, every output compared in every cycle."""
    bench = GateBench(dut, 21)
    prm, rng, model = bench.params, bench.rng, bench.model
    # The default prescaler's tick is 50,000 cycles: windows and times of 0 and 1 tick.
    bench.config.update(win_open_ticks=0, timeout_ticks=1, warn_ticks=0, ramp_ticks=0,
                        reset_ticks=0, fault_en=prm.fault_mask, fault_fatal=0)
    await bench.start()
    # Key alternation, the HV command, wrong keys.
    await bench.step(cmd("hv_on", prm.exit_key))
    await bench.step(hv_cmd(prm))
    for _ in range(4):
        await bench.run(rng.randrange(5))
        await good_kick(bench)
    assert bench.last["hv_en"] == 1
    await bench.step(kick(model.expected_key ^ 0x0100))          # wrong key: WARN, HV kept
    await good_kick(bench)                                        # recovered in WARN
    # Every fault input, recoverable and not; several in one cycle; the request.
    for index in range(prm.num_fault):
        await fresh_run(bench)
        await fault_episode(bench, 1 << index, fatal=False)
        assert bench.last["last_cause"] == CAUSE_FAULT_BASE + index, f"fault input {index}"
    await fault_episode(bench, 1 << (prm.num_fault - 1), fatal=True)
    await bench.step(dict(fault_in=0b1011, safe_req=1, cause_clr=1))
    await until_state(bench, (ST_SAFE,))
    await bench.step(exit_cmd(prm))
    # Refused HV commands: with a fault event in RUN, then in WARN (with the recovering kick).
    await bench.step(dict(hv_cmd(prm), fault_in=1))
    await bench.step(dict(hv_cmd(prm), **kick(model.expected_key)))
    assert model.state == ST_RUN
    await bench.step()
    assert bench.last["hv_en"] == 0
    # The repeat latch and the ground command.
    await fresh_run(bench)
    await enter(bench, ST_LATCHED)
    for pins in (exit_cmd(prm), cmd("ground", prm.exit_key), {}, {}):
        await bench.step(pins)
    assert model.state == ST_LATCHED and bench.last["ctrl_rst_n"] == 0
    await bench.step(ground_cmd(prm))
    await bench.step(exit_cmd(prm))
    # A ramp-down of one tick: the readout goes off 50,001 cycles after the high voltage.
    await bench.step(hv_cmd(prm))
    bench.config["ramp_ticks"] = 1
    await bench.step(dict(safe_req=1))
    await until_state(bench, (ST_ENTRY_RAMP,))
    bench.record = []
    await until_state(bench, (ST_ENTRY_RESET,), limit=prm.prescale + 4)
    assert len(bench.record) == prm.prescale + 1 and all(
        got["hv_en"] == 0 and got["readout_en"] == 1 for _, _, got in bench.record)
    bench.record = None
    bench.config["ramp_ticks"] = 0
    await until_state(bench, (ST_SAFE,))
    await bench.step(exit_cmd(prm))
    # A timeout of one tick: no kick for 50,000 cycles.
    await bench.step()
    await until_state(bench, (ST_WARN, ST_ENTRY_RAMP), limit=prm.prescale + 4)
    assert model.info.timeout
    await back_to_run(bench)
    # Every replica bit upset once, in random states, beside random traffic.
    targets = [(path, replica, bit) for path, width in prm.registers()
               for replica in range(prm.num_rep) for bit in range(width)]
    rng.shuffle(targets)
    traffic = RandomTraffic(rng, prm, rates=dict(fault=0.02, safe_req=0.005, cmd=0.05))

    def quick_kicks(bench_now):
        # Kick within a few cycles of each segment's start, so that RUN lasts.
        pins = traffic(bench_now)
        if bench_now.model.state == ST_RUN and bench_now.model.segment_cycle == 3:
            pins.update(kick(bench_now.model.expected_key))
        elif "kick" in pins and bench_now.model.state == ST_RUN and \
                bench_now.model.segment_cycle > 3:
            pins.pop("kick")
        return pins

    bench.traffic = quick_kicks
    last_path = None
    states = set()
    num_targets = len(targets)
    while targets:
        path, replica, bit = targets[-1]
        if path != last_path:
            targets.pop()
            bench.upset_next(path, replica, bit)
            last_path = path
        else:
            last_path = None
        states.add(model.state)
        await bench.step()
        if last_path is None and rng.random() < 0.01:
            # A reset in operation, in a cycle without an upset in the next.
            bench.reset_after_sample()
            await bench.step()
            await bench.reset(rng.randint(1, 2))
    assert bench.upsets_done == num_targets
    for _ in range(NUM_RANDOM):
        await bench.step()
        if rng.random() < 0.002:
            bench.reset_after_sample()
            await bench.step()
            await bench.reset(1)
    bench.traffic = None
    await back_to_run(bench)
    dut._log.info("gate top level: %d upsets (states %s), %d cycles compared",
                  bench.upsets_done, sorted(states), bench.compared)
