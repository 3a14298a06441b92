"""safe_seq single-replica upsets: every bit of every replica of every TMR register, upset in
every sequencer state, changes no output in any cycle. The model sees no upset (with TMR a
replica upset leaves its voted registers alone), so the bench's comparison in every cycle is the
comparison with the block as it would run without the upset. No register is upset in two
consecutive cycles, so that each upset is healed before the next one of that register."""

import cocotb

from safe_seq.wd_bench import Bench
from safe_seq.wd_model import (ST_ENTRY_RAMP, ST_ENTRY_RESET, ST_LATCHED, ST_RUN, ST_SAFE,
                               ST_WARN, STATE_NAMES)
from safe_seq.wd_stim import back_to_run, enter, fresh_run, kick

SEED = 73
# Upsets in one cycle, on different registers.
PER_CYCLE = 4
# Longest stay in one state for the default prescaler, whose tick is 50,000 cycles.
HOLD_TICKS_SLOW = 1


def targets(prm):
    return [(path, replica, bit) for path, width in prm.registers()
            for replica in range(prm.num_rep) for bit in range(width)]


async def upsets_in_state(bench, state, todo):
    """Upsets from todo (removed as they are applied) while the block stays in state; returns
    how many were applied in it."""
    prm, rng, model = bench.params, bench.rng, bench.model
    applied = 0
    last_cycle_regs = set()
    while todo and model.state == state:
        chosen, regs = [], set()
        for target in list(todo):
            path = target[0]
            if path in regs or path in last_cycle_regs:
                continue
            chosen.append(target)
            regs.add(path)
            if len(chosen) == PER_CYCLE:
                break
        for target in chosen:
            todo.remove(target)
            path, replica, bit = target
            bench.upset_next(path, replica, bit)
        pins = {}
        if state == ST_RUN and model.segment_cycle + 1 >= bench.config["timeout_ticks"] * \
                prm.prescale:
            pins = kick(model.expected_key)       # the window's last cycle: stay in RUN
        elif state == ST_WARN and rng.random() < 0.05:
            pins = dict(fault_in=1)               # a fault in WARN keeps it
        await bench.step(pins)
        applied += len(chosen)
        last_cycle_regs = regs
    return applied


@cocotb.test()
async def upsets_every_bit_every_state(dut):
    """Every replica bit of every TMR register upset once in each state (RUN, WARN, both steps of
    SAFE_ENTRY, SAFE, LATCHED), up to four registers a cycle; every output compared with the
    upset-free model in every cycle."""
    bench = Bench(dut, SEED)
    await bench.start()
    prm, rng = bench.params, bench.rng
    assert prm.tmr_ctrl, "needs TMR_CTRL = 1: one copy has no replica to outvote an upset"
    top = prm.time_max
    hold = top if top * prm.prescale <= 400 else HOLD_TICKS_SLOW
    # Only the state under test waits; the way to it and back is as short as it can be.
    time_input = {ST_WARN: "warn_ticks", ST_ENTRY_RAMP: "ramp_ticks",
                  ST_ENTRY_RESET: "reset_ticks"}
    states = [ST_RUN, ST_WARN, ST_ENTRY_RAMP, ST_ENTRY_RESET, ST_SAFE, ST_LATCHED]
    if prm.repeat_limit == 1:
        states.remove(ST_WARN)
    every = targets(prm)
    counts = {}
    for state in states:
        todo = list(every)
        rng.shuffle(todo)
        counts[state] = 0
        visits = 0
        while todo:
            visits += 1
            assert visits < 200, f"{STATE_NAMES[state]}: upsets not done in 200 visits"
            bench.config.update(win_open_ticks=0, timeout_ticks=hold, warn_ticks=0,
                                ramp_ticks=0, reset_ticks=0)
            if state in time_input:
                bench.config[time_input[state]] = hold
            await fresh_run(bench)
            await enter(bench, state)
            counts[state] += await upsets_in_state(bench, state, todo)
            # Leave at once: every time to zero, then the ordinary way back.
            bench.config.update(warn_ticks=0, ramp_ticks=0, reset_ticks=0)
            await back_to_run(bench)
        assert counts[state] == len(every)
    assert bench.upsets_done == len(every) * len(states)
    dut._log.info("upsets: %d replica bits in each of %s, %d upsets, %d cycles compared",
                  len(every), [STATE_NAMES[state] for state in states], bench.upsets_done,
                  bench.compared)
