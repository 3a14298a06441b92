"""Gate-level tests of spec_hist's netlist in Icarus with the sky130hd cell models.

From unknown values through reset: every output known and at its reset value before the first
clock edge and through reset, then as the model says through INIT and the start of CLEAR. Then
one top-level test against the model through the bench, every output compared in every cycle:
the clear from random RAM, the same bin on every cycle, a bin at every distance, random values
with under- and overflow, single and double RAM upsets (bins in flight among them), a swap with
events in flight, the readout with back-pressure and a swap held during it, and a reset in the
second readout, with the readout's latency measured on the pins. Replica upsets and upsets of
the read data registers run in the RTL benches."""

import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from spec_hist import sh_stim
from spec_hist.sh_bench import OUTPUTS, Bench, params, start_clock
from spec_hist.sh_model import (ACC_DEPTH, DRAIN_CYCLES, READOUT, RO_LATENCY, ShModel,
                                header_fields)

# Every output is control state or gated by it: out_data and the memory address and data pins
# are zero while their valid or enable is low, which reset clears. None is left out.
CONTROL_OUTPUTS = OUTPUTS
RESET_CYCLES = 4
RUN_CYCLES = 24
# Bins upset at rest in the top-level test, as many again left for the readout to find.
NUM_COLD = 8


def unknown_outputs(dut):
    return {name: str(getattr(dut, name).value) for name in CONTROL_OUTPUTS
            if not getattr(dut, name).value.is_resolvable}


def check_port_widths(dut, prm):
    """The netlist's ports match the parameters the model runs with."""
    widths = {"in_value": prm.value_w, "bin_offset": prm.value_w, "bin_shift": prm.shift_w,
              "out_data": 32, "mem0_rd_addr": prm.bin_w, "mem0_rd_data": prm.code_w,
              "mem1_wr_data": prm.code_w, "err_bin": prm.bin_w}
    wrong = {name: (len(getattr(dut, name)), width) for name, width in widths.items()
             if len(getattr(dut, name)) != width}
    assert not wrong, f"netlist port widths (netlist, expected): {wrong}"


@cocotb.test()
async def gate_reset_from_x(dut):
    """Every flop starts unknown. rst_n is held low from time zero with every other input driven
    at random (offers, period_end, out_ready, read data): the asynchronous reset makes every
    output known and zero before the first clock edge, and they stay so through reset. Released,
    every output stays known and equal to the model's in every cycle of INIT and CLEAR."""
    prm = params()
    check_port_widths(dut, prm)
    assert unknown_outputs(dut), "outputs were already known before reset: nothing started from X"
    rng = random.Random(5)
    model = ShModel(prm)

    def drive(rst_n):
        pins = {"rst_n": rst_n, "in_valid": rng.getrandbits(1),
                "in_value": rng.getrandbits(prm.value_w),
                "bin_offset": rng.getrandbits(prm.value_w),
                "bin_shift": rng.getrandbits(prm.shift_w), "period_end": rng.getrandbits(1),
                "out_ready": rng.getrandbits(1), "mem0_rd_data": rng.getrandbits(prm.code_w),
                "mem1_rd_data": rng.getrandbits(prm.code_w)}
        for name, value in pins.items():
            getattr(dut, name).value = value
        return pins

    def check(label):
        unknown = unknown_outputs(dut)
        assert not unknown, f"{label}: outputs unknown: {unknown}"
        got = {name: int(getattr(dut, name).value) for name in CONTROL_OUTPUTS}
        want = model.outputs()
        want["tmr_err"] = 0
        assert got == want, f"{label}: outputs {got}, model {want}"

    drive(0)
    await Timer(5, "ns")
    check("rst_n low, before the first clock edge")
    assert all(value == 0 for value in model.outputs().values())
    await start_clock(dut)
    for cycle in range(RESET_CYCLES):
        await RisingEdge(dut.clk)
        drive(0)
        await FallingEdge(dut.clk)
        check(f"reset cycle {cycle}")
        model.step(rst_n=0)
    # Released at a falling edge: the next rising edge ends cycle 0 (INIT). An offer stays up
    # (in_ready is low), the other inputs random; the model runs beside.
    held_value = rng.getrandbits(prm.value_w)
    for cycle in range(RUN_CYCLES):
        pins = drive(1)
        dut.in_valid.value = 1
        dut.in_value.value = held_value
        model.step(rst_n=1, in_valid=1, in_value=held_value, bin_offset=pins["bin_offset"],
                   bin_shift=pins["bin_shift"], period_end=pins["period_end"],
                   out_ready=pins["out_ready"])
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        check(f"cycle {cycle + 1} after release")
    dut._log.info("gate reset from X: %d outputs known and zero before the first edge, through "
                  "%d reset cycles, and as the model says for %d cycles after release",
                  len(CONTROL_OUTPUTS), RESET_CYCLES, RUN_CYCLES)


@cocotb.test()
async def gate_top_level(dut):
    """One pass through every function, kept short for the gate-level simulator: the clear from
    random RAM, the same bin on every cycle and a bin at every distance, random values with
    under- and overflow; single and double RAM upsets in bins read again later, in bins left for
    the readout and in bins in flight; a swap with events in flight, the readout with
    back-pressure and a swap held during it; a reset in the second readout."""
    prm = params()
    rng = random.Random(6)
    bench = Bench(dut, 6)
    bench.tally_check = False           # restarts lose counts: the model predicts them
    await bench.start()
    await bench.until_accum()
    cold = list(range(100, 100 + 2 * NUM_COLD))
    reread, left = cold[:NUM_COLD], cold[NUM_COLD:]
    bench.feed(list(sh_stim.same_bin(9, 60))
               + list(sh_stim.every_distance(rng, 64, 17, ACC_DEPTH + 2, 2)) + cold)
    await bench.drain(end_period=False)
    # Upsets in words at rest: one or two bits each; half are read again by the accumulation.
    for number, bin_index in enumerate(cold):
        bench.flip_at(bench.cycle + number, 0, bin_index,
                      rng.sample(range(prm.code_w), 1 + number % 2))
    await bench.run(len(cold) + 1)
    bench.mapping = sh_stim.Mapping(prm.value_w, prm.num_bins, 3000, 1)
    values = list(sh_stim.uniform_values(rng, bench.mapping, 300))
    bench.feed(reread + values + reread, gap_prob=0.1)
    # Upsets of bins in flight: the forwarded count ignores them.
    for _ in range(4):
        await bench.run(rng.randrange(20, 40))
        model = bench.model
        if model.w_stage is not None and (model.w_stage.bank, model.w_stage.bin) not in \
                bench.upset_words:
            bench.flip_at(bench.cycle, model.w_stage.bank, model.w_stage.bin,
                          rng.sample(range(prm.code_w), 2))
    # A swap with events in flight; the readout with back-pressure, a strobe held during it.
    bench.period_end_at.add(bench.cycle)
    bench.consumer.ready_prob = 0.8
    await bench.run(1)
    await bench.until_state(READOUT)
    bench.period_end_at.add(bench.cycle + 40)
    await bench.until_accum()
    bench.source = None
    await bench.run(1)
    await bench.until_state(READOUT)
    await bench.run(60)
    await bench.reset(2)
    await bench.run(30)
    heads = [header_fields([w for _, w, _, _ in readout]) for readout in bench.readouts]
    flagged = sum(flag for readout in bench.readouts for _, _, flag, _ in readout)
    dut._log.info("gate top level: %d cycles, %d events, %d readouts, %d RAM upsets, %d error "
                  "reports, %d words flagged, headers %s; every output compared with the model "
                  "in every cycle", bench.cycle, len(bench.accepted), len(bench.readouts),
                  bench.upsets_done, len(bench.reports), flagged, heads)
    assert bench.upsets_done >= 2 * NUM_COLD and len(bench.reports) >= NUM_COLD
    assert len(bench.readouts) == 1 and flagged > 0 and heads[0]["late"] == 0
    assert len(bench.swap_cycles) == 2 and heads[0]["underflow"] and heads[0]["overflow"]
    # The netlist's readout latency on its pins: the first word offered in n+9 after the swap.
    first_valid = min(cycle for cycle in bench.valid_cycles if cycle > bench.swap_cycles[0])
    assert first_valid == bench.swap_cycles[0] + DRAIN_CYCLES + 1 + RO_LATENCY == \
        bench.swap_cycles[0] + 9, f"first out_valid {first_valid - bench.swap_cycles[0]} cycles " \
        f"after the swap"
