"""safe_seq with states planted in every replica of a register, which the block cannot reach by
itself: an illegal sequencer state in every state (SAFE_ENTRY in the next cycle, the full
sequence, LATCHED again from LATCHED), random register contents followed by random traffic, and
the jumps that each break a rule a bound checker guards. The model takes the same planted value,
so every output is still compared with it in every cycle.

Without the checkers each test must pass; with them, each trip_* test must stop at the assertion
that guards the broken rule (see the pytest file)."""

import cocotb

from safe_seq.wd_bench import Bench
from safe_seq.wd_model import (CAUSE_SEQ_ILLEGAL, OUT_CTRL_RST_N, SEEN_ILLEGAL, ST_ENTRY_RAMP,
                               ST_ENTRY_RESET, ST_LATCHED, ST_RUN, ST_SAFE, ST_WARN, STATE_NAMES,
                               decode)
from safe_seq.wd_stim import RandomTraffic, back_to_run, enter, fresh_run, kick, until_state

SEED = 97
STATE = "u_seq.u_state_tmr"
STEP = "u_seq.u_step_tmr"
HV = "u_seq.u_hv_tmr"
COUNT = "u_cause.u_count_tmr"
OUT = "u_seq.u_out_tmr"
FIRST = "u_cause.u_first_tmr"
LAST = "u_cause.u_last_tmr"
SEEN = "u_cause.u_seen_tmr"
KEY = "u_window.u_key_tmr"


async def new_bench(dut, seed, **config):
    bench = Bench(dut, seed)
    top = bench.params.time_max
    bench.config.update(win_open_ticks=0, timeout_ticks=top, warn_ticks=min(3, top),
                        ramp_ticks=min(3, top), reset_ticks=min(3, top))
    bench.config.update(config)
    await bench.start()
    return bench


def expect(got, where, **values):
    wrong = {name: (got[name], value) for name, value in values.items() if got[name] != value}
    assert not wrong, f"{where}: (got, specified) {wrong}"


def outputs_of(state, hv_on):
    """The specification's output table: the four registered outputs in a state."""
    hv_en, readout_en, ctrl_rst_n, warn = {
        ST_RUN: (hv_on, 1, 1, 0), ST_WARN: (hv_on, 1, 1, 1), ST_ENTRY_RAMP: (0, 1, 1, 0),
        ST_ENTRY_RESET: (0, 0, 0, 0), ST_SAFE: (0, 0, 1, 0), ST_LATCHED: (0, 0, 0, 0)}[state]
    return dict(hv_en=hv_en, readout_en=readout_en, ctrl_rst_n=ctrl_rst_n, warn=warn)


async def plant_state(bench, state):
    """A legal state planted with the output register's value for it, so that the outputs agree
    with the state and only the rule of the jump itself is broken."""
    bench.load_at(bench.cycle + 1, OUT, decode(state, 0))
    return await plant(bench, STATE, state)


async def plant(bench, path, value):
    """value in every replica of the register at path, in the coming cycle; returns its
    outputs."""
    bench.load_at(bench.cycle + 1, path, value)
    return await bench.step()


@cocotb.test()
async def illegal_state_every_state(dut):
    """Codes 6 and 7 planted in every state: in that cycle the code on seq_state and the outputs
    the output register holds, those of the state planted over; in the next cycle ENTRY_RAMP and
    its outputs (high voltage off, readout on, controller released, no warning) with the
    illegal-state cause recorded, and SAFE_ENTRY runs in full to SAFE, or to LATCHED when planted
    in LATCHED (repeat count at the limit). Fault inputs and kicks in the illegal cycle are not
    seen."""
    bench = await new_bench(dut, SEED)
    prm = bench.params
    model = bench.model
    states = [ST_RUN, ST_WARN, ST_ENTRY_RAMP, ST_ENTRY_RESET, ST_SAFE, ST_LATCHED]
    if prm.repeat_limit == 1:
        states.remove(ST_WARN)
    for state in states:
        for code in (6, 7):
            await fresh_run(bench)
            await enter(bench, state)
            repeat = model.repeat
            held = outputs_of(state, model.hv_on)
            bench.load_at(bench.cycle + 1, STATE, code)
            got = await bench.step(dict(kick(model.expected_key), fault_in=prm.fault_mask,
                                        safe_req=1, cause_clr=1))
            where = f"code {code} planted in {STATE_NAMES[state]}"
            expect(got, where, seq_state=code, **held)
            got = await bench.step()
            expect(got, where + ", next cycle", seq_state=ST_ENTRY_RAMP,
                   **outputs_of(ST_ENTRY_RAMP, 0),
                   last_cause=CAUSE_SEQ_ILLEGAL, first_cause=CAUSE_SEQ_ILLEGAL,
                   cause_seen=1 << SEEN_ILLEGAL, fault_count=1, repeat_count=repeat)
            await until_state(bench, (ST_ENTRY_RESET,))
            await until_state(bench, (ST_SAFE, ST_LATCHED))
            final = ST_LATCHED if repeat >= prm.repeat_limit else ST_SAFE
            assert model.state == final, f"{where}: ended in {STATE_NAMES[model.state]}"
            await back_to_run(bench)
    dut._log.info("illegal states: %d cycles compared", bench.compared)


def random_contents(bench):
    """A random value for every register, each within what its state allows: the prescaler
    below PRESCALE, the repeat count at most REPEAT_LIMIT, the high-voltage flag only in RUN and
    WARN, the non-recoverable flag only in WARN, cause codes that exist."""
    prm, rng = bench.params, bench.rng
    state = rng.choice([ST_RUN, ST_RUN, ST_WARN, ST_ENTRY_RAMP, ST_ENTRY_RESET, ST_SAFE,
                        ST_LATCHED])
    codes = [0, 1, 2, 3, 4, 5] + [16 + index for index in range(prm.num_fault)]
    values = {
        "u_window.u_ticks_tmr": rng.randint(0, prm.time_max),
        "u_window.u_key_tmr": rng.getrandbits(1),
        STATE: state,
        STEP: rng.randint(0, prm.time_max),
        "u_seq.u_repeat_tmr": prm.repeat_limit if state == ST_LATCHED else
        rng.randint(0, prm.repeat_limit),
        HV: rng.getrandbits(1) if state in (ST_RUN, ST_WARN) else 0,
        "u_seq.u_fatal_tmr": rng.getrandbits(1) if state == ST_WARN else 0,
        "u_cause.u_first_tmr": rng.choice(codes),
        "u_cause.u_last_tmr": rng.choice(codes),
        "u_cause.u_seen_tmr": rng.getrandbits(prm.num_cause),
        COUNT: rng.randint(0, prm.count_max),
    }
    if prm.prescale > 1:
        values["u_prescaler.gen_count.u_presc_tmr"] = rng.randrange(prm.prescale)
    return values


@cocotb.test()
async def random_initial_state(dut):
    """Random contents in every register at once (all replicas alike), then random traffic; the
    model starts from the same contents. Forty times, with a reset after every fourth."""
    bench = await new_bench(dut, SEED + 1)
    prm, rng = bench.params, bench.rng
    traffic = RandomTraffic(rng, prm)
    for trial in range(40):
        for path, value in random_contents(bench).items():
            bench.load_at(bench.cycle + 1, path, value)
        bench.traffic = traffic
        await bench.run(rng.randint(20, 120))
        bench.traffic = None
        if trial % 4 == 3:
            bench.reset_after_sample()
            await bench.step()
            await bench.reset(1)
    dut._log.info("random initial state: %d cycles compared", bench.compared)


@cocotb.test()
async def trip_illegal_state(dut):
    bench = await new_bench(dut, SEED + 2)
    await plant(bench, STATE, 6)
    await bench.run(3)


@cocotb.test()
async def trip_safe_left(dut):
    """RUN planted in SAFE: SAFE left without an exit command."""
    bench = await new_bench(dut, SEED + 3)
    await enter(bench, ST_SAFE)
    await bench.step()
    got = await plant_state(bench, ST_RUN)
    expect(got, "RUN planted in SAFE", seq_state=ST_RUN, readout_en=1)
    await bench.run(3)


@cocotb.test()
async def trip_latched_left(dut):
    """SAFE planted in LATCHED: the controller released without a ground command."""
    bench = await new_bench(dut, SEED + 4)
    await enter(bench, ST_LATCHED)
    await bench.step()
    got = await plant_state(bench, ST_SAFE)
    expect(got, "SAFE planted in LATCHED", seq_state=ST_SAFE, ctrl_rst_n=1)
    await bench.run(3)


@cocotb.test()
async def trip_readout_early(dut):
    """The step counter planted at the ramp-down time in ENTRY_RAMP's second cycle: the readout
    goes off one ramp-down time too early, high voltage having been off two cycles."""
    bench = await new_bench(dut, SEED + 5)
    await enter(bench, ST_ENTRY_RAMP)
    await bench.step()
    await plant(bench, STEP, bench.config["ramp_ticks"])
    got = await bench.step()
    expect(got, "ramp cut short", seq_state=ST_ENTRY_RESET, readout_en=0)
    await bench.run(3)


@cocotb.test()
async def trip_reset_short(dut):
    """The step counter planted at the reset time in ENTRY_RESET's second cycle: the controller
    reset pulse lasts two cycles."""
    bench = await new_bench(dut, SEED + 6)
    await enter(bench, ST_ENTRY_RESET)
    await bench.step()
    await plant(bench, STEP, bench.config["reset_ticks"])
    got = await bench.step()
    expect(got, "reset cut short", seq_state=ST_SAFE, ctrl_rst_n=1)
    await bench.run(3)


@cocotb.test()
async def trip_hv_without_command(dut):
    """The high-voltage flag planted in RUN with the output register's high-voltage bit: hv_en
    rises without a command."""
    bench = await new_bench(dut, SEED + 7)
    await bench.run(2)
    bench.load_at(bench.cycle + 1, OUT, decode(ST_RUN, 1))
    got = await plant(bench, HV, 1)
    expect(got, "HV planted in RUN", hv_en=1, seq_state=ST_RUN)
    await bench.run(3)


@cocotb.test()
async def trip_hv_flag_alone(dut):
    """The high-voltage flag alone planted in RUN: hv_en follows from the next cycle, so in the
    planted cycle the output is not the flag."""
    bench = await new_bench(dut, SEED + 14)
    await bench.run(2)
    got = await plant(bench, HV, 1)
    expect(got, "HV flag planted in RUN", hv_en=0, seq_state=ST_RUN)
    got = await bench.step()
    expect(got, "the cycle after", hv_en=1, seq_state=ST_RUN)
    await bench.run(3)


@cocotb.test()
async def trip_count_jump(dut):
    """The fault counter planted two above its value: a step of two without events."""
    bench = await new_bench(dut, SEED + 8)
    await bench.run(2)
    got = await plant(bench, COUNT, 2)
    expect(got, "count planted", fault_count=2)
    await bench.run(3)


@cocotb.test()
async def trip_latched_entered(dut):
    """LATCHED planted in the cycle in which ENTRY_RESET, below the repeat limit, gives SAFE:
    latched without reaching the limit."""
    bench = await new_bench(dut, SEED + 9)
    await enter(bench, ST_ENTRY_RESET)
    await until_state(bench, (ST_SAFE,))
    assert bench.model.repeat < bench.params.repeat_limit
    got = await plant_state(bench, ST_LATCHED)
    expect(got, "LATCHED planted after ENTRY_RESET", seq_state=ST_LATCHED, ctrl_rst_n=0)
    await bench.run(3)


@cocotb.test()
async def trip_first_cause(dut):
    """The first cause planted over a recorded one, without a clear."""
    bench = await new_bench(dut, SEED + 10)
    await bench.step(dict(safe_req=1))
    await bench.step()
    got = await plant(bench, FIRST, CAUSE_SEQ_ILLEGAL)
    expect(got, "first cause planted", first_cause=CAUSE_SEQ_ILLEGAL)
    await bench.run(3)


@cocotb.test()
async def trip_last_cause(dut):
    """The last cause planted without an event."""
    bench = await new_bench(dut, SEED + 11)
    await bench.run(2)
    got = await plant(bench, LAST, CAUSE_SEQ_ILLEGAL)
    expect(got, "last cause planted", last_cause=CAUSE_SEQ_ILLEGAL)
    await bench.run(3)


@cocotb.test()
async def trip_seen_cleared(dut):
    """A recorded cause_seen bit planted clear, without a clear."""
    bench = await new_bench(dut, SEED + 12)
    await bench.step(dict(safe_req=1))
    await bench.step()
    got = await plant(bench, SEEN, 0)
    expect(got, "cause_seen planted clear", cause_seen=0)
    await bench.run(3)


@cocotb.test()
async def trip_upset_twice(dut):
    """One register upset in two consecutive cycles, in different replicas: the disagreement
    lasts over an edge (the bench's upsets never do this; with TMR no output changes)."""
    bench = await new_bench(dut, SEED + 13)
    prm = bench.params
    await bench.run(2)
    bench.upset_next(KEY, 0, 0)
    await bench.step()
    bench.upset_next(KEY, prm.num_rep - 1, 0)
    await bench.step()
    await bench.run(3)


@cocotb.test()
async def trip_ctrl_rst_between_edges(dut):
    """ctrl_rst_n written high into every replica of the output register 8 ns after an edge in
    LATCHED: the controller released between two clock edges. The next edge reloads LATCHED's
    row."""
    bench = await new_bench(dut, SEED + 15)
    await enter(bench, ST_LATCHED)
    await bench.step()
    bench.load_between_edges(bench.cycle + 1, OUT,
                             decode(ST_LATCHED, 0) | (1 << OUT_CTRL_RST_N), 8)
    got = await bench.step()
    expect(got, "controller released between edges", seq_state=ST_LATCHED, ctrl_rst_n=1)
    got = await bench.step()
    expect(got, "the next cycle", seq_state=ST_LATCHED, ctrl_rst_n=0)
    await bench.run(3)


@cocotb.test()
async def trip_cycle0_outputs(dut):
    """WARN planted in cycle 0 after reset, the output register at WARN's row but with the
    controller still in reset: every rule of the state and of the controller reset holds, but
    the outputs of cycle 0 are not the reset values."""
    bench = await new_bench(dut, SEED + 16)
    bench.load_at(bench.cycle + 1, OUT, decode(ST_WARN, 0) & ~(1 << OUT_CTRL_RST_N))
    got = await plant(bench, STATE, ST_WARN)
    expect(got, "WARN planted in cycle 0", seq_state=ST_WARN, warn=1, readout_en=1,
           ctrl_rst_n=0)
    got = await bench.step()
    expect(got, "the cycle after", seq_state=ST_WARN, warn=1, ctrl_rst_n=1)
    await bench.run(3)

