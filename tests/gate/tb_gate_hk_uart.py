"""Gate-level tests of hk_uart's netlist in Icarus with the sky130hd cell models.

From unknown values through reset: rst_n held low from time zero with every other input driven
(triggers, pulses, periods, divisors): uart_tx, busy and tmr_err known and at their reset values
(the line high) before the first clock edge and through reset, and idle after the release.
Then one top-level test: frames at two divisors with pulses and an overrun, every output
compared with the model in every cycle and each frame decoded by the receiver model and
checked against the words, pulses and overruns driven."""

import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from hk_uart.hk_bench import OUTPUTS, Bench, build_params, start_clock
from hk_uart.hk_model import HkUartModel, Inputs, Params

RESET_CYCLES = 4
IDLE_CYCLES = 20
# Every output is control state: uart_tx and busy come from the framer and transmitter, tmr_err
# from its flop; none is left out.
CONTROL_OUTPUTS = OUTPUTS
RESET_VALUES = {"uart_tx": 1, "busy": 0, "tmr_err": 0}
# Stands for an unknown bit in a sampled output: it equals no value the model predicts.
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
    widths = {"hk_in": 16 * prm.num_hk, "pulse_in": prm.num_pulse, "period": prm.period_w,
              "baud_div": 20}
    wrong = {name: (len(getattr(dut, name)), width) for name, width in widths.items()
             if len(getattr(dut, name)) != width}
    assert not wrong, f"netlist port widths (netlist, expected): {wrong}"


@cocotb.test()
async def gate_reset_from_x(dut):
    prm = Params.from_dict(build_params())
    check_port_widths(dut, prm)
    assert unknown_controls(dut), "outputs were already known before reset: nothing started from X"
    rng = random.Random(5)
    model = HkUartModel(prm)

    def drive(rst_n, trigger):
        inputs = Inputs(rst_n=rst_n, hk_in=tuple(rng.getrandbits(16) for _ in range(prm.num_hk)),
                        pulse_in=rng.getrandbits(prm.num_pulse), trigger=trigger,
                        period=rng.choice([0, 1, 5, rng.getrandbits(prm.period_w)]),
                        baud_div=rng.getrandbits(20))
        dut.rst_n.value = rst_n
        dut.hk_in.value = sum(word << (16 * index) for index, word in enumerate(inputs.hk_in))
        dut.pulse_in.value = inputs.pulse_in
        dut.trigger.value = trigger
        dut.period.value = inputs.period
        dut.baud_div.value = inputs.baud_div
        return inputs

    def check(label, inputs):
        unknown = unknown_controls(dut)
        assert not unknown, f"{label}: outputs unknown: {unknown}"
        got = {name: int(getattr(dut, name).value) for name in CONTROL_OUTPUTS}
        want = model.cycle(inputs).as_dict()
        assert got == want == RESET_VALUES, f"{label}: outputs {got}, model {want}"

    inputs = drive(0, 1)
    await Timer(5, "ns")
    check("rst_n low, before the first clock edge", inputs)
    await start_clock(dut)
    for cycle in range(RESET_CYCLES):
        await RisingEdge(dut.clk)
        inputs = drive(0, cycle % 2)
        await FallingEdge(dut.clk)
        check(f"reset cycle {cycle}", inputs)
    # Released with no start request: the line stays high, busy low, nothing flagged.
    for cycle in range(IDLE_CYCLES):
        await RisingEdge(dut.clk)
        inputs = Inputs(rst_n=1, hk_in=(0,) * prm.num_hk)
        dut.rst_n.value = 1
        dut.trigger.value = 0
        dut.period.value = 0
        dut.pulse_in.value = 0
        await FallingEdge(dut.clk)
        unknown = unknown_controls(dut)
        assert not unknown, f"cycle {cycle} after release: outputs unknown: {unknown}"
        got = {name: int(getattr(dut, name).value) for name in CONTROL_OUTPUTS}
        assert got == model.cycle(inputs).as_dict() == RESET_VALUES, f"cycle {cycle}: {got}"
    dut._log.info("gate reset from X: %d outputs known and at their reset values before the "
                  "first edge, through %d reset cycles and %d idle cycles after release",
                  len(CONTROL_OUTPUTS), RESET_CYCLES, IDLE_CYCLES)


class GateBench(Bench):
    """The block's bench on the netlist, outputs read through Resolved."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.out_handles = {name: Resolved(handle) for name, handle in self.out_handles.items()}


@cocotb.test()
async def gate_frames(dut):
    """A reset, then a frame at 2.0625 cycles a bit with random words and pulses, a trigger
    during it (an overrun), and a second frame at 3.5 cycles a bit that carries the overrun;
    every output compared with the model in every cycle, each frame decoded by the receiver."""
    bench = GateBench(dut, 7)
    bench.baud_div = 33
    await bench.start()
    prm = bench.prm
    bench.hk = [bench.rng.getrandbits(16) for _ in range(prm.num_hk)]
    bench.pulse_source = iter(lambda: bench.rng.getrandbits(prm.num_pulse), None)
    start = bench.cycle + 1
    bench.triggers |= {start, start + 100}
    await bench.run(2)
    await bench.run_until_idle(fast=False)
    bench.pulse_source = None
    bench.baud_div = 56
    bench.hk = [bench.rng.getrandbits(16) for _ in range(prm.num_hk)]
    frame, counter, words, receiver = await bench.frame(fast=False)
    assert len(bench.scoreboard.frames) == 2
    assert counter == 1 and words[-1] == 1 and words[:prm.num_hk] == bench.hk
    dut._log.info("gate frames: %d frames decoded, %d cycles compared with the model",
                  len(bench.scoreboard.frames), bench.compared)
