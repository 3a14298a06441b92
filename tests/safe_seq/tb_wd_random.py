"""safe_seq random tests on fixed seeds: kick, fault and command traffic against the model with
random settings, storms of faults without good kicks that reach the latch, single-replica upsets
and resets in operation; and a reset in every state, mid-cycle and at a cycle's start. Every
output is compared with the model in every cycle."""

import cocotb

from safe_seq.wd_bench import Bench
from safe_seq.wd_model import (ST_ENTRY_RAMP, ST_ENTRY_RESET, ST_LATCHED, ST_RUN, ST_SAFE,
                               ST_WARN, STATE_NAMES)
from safe_seq.wd_stim import RandomTraffic, back_to_run, enter, fresh_run

SEED = 41
# The specification's reset values ("Ports", "Reset"), held through reset and cycle 0: the
# controller in reset. In cycle 1 the controller is released (RUN's row).
RESET_OUTPUTS = dict(hv_en=0, readout_en=1, ctrl_rst_n=0, warn=0, seq_state=ST_RUN,
                     repeat_count=0, first_cause=0, last_cause=0, cause_seen=0, fault_count=0)
# Cycles of random traffic, at most: a prescaler of P makes every timed state P times longer.
TRAFFIC_CYCLES = 24000
PHASE_CYCLES = 600


def random_config(bench):
    prm, rng = bench.params, bench.rng
    top = prm.time_max
    short = min(top, max(1, 12 // prm.prescale))

    def pick():
        return rng.choice([0, 1, rng.randint(0, short), rng.randint(0, short), top
                           if top * prm.prescale <= 60 else short])

    win = pick()
    tout = pick()
    if rng.random() < 0.8:
        tout = max(tout, min(top, win + 1 + rng.randrange(max(1, short))))
    return dict(win_open_ticks=win, timeout_ticks=tout, warn_ticks=pick(), ramp_ticks=pick(),
                reset_ticks=pick(),
                fault_en=rng.choice([prm.fault_mask, rng.getrandbits(prm.num_fault)]),
                fault_fatal=rng.choice([0, rng.getrandbits(prm.num_fault)]))


def upset_paths(prm):
    return [(path, width) for path, width in prm.registers()]


@cocotb.test()
async def random_traffic(dut):
    """Phases of random settings and traffic: normal (kicks in the window, rare faults and
    commands), storms (faults, bad kicks and no good kick, so episodes pile up to the latch) and
    quiet ones; single-replica upsets at random cycles (with TMR); resets in operation."""
    bench = Bench(dut, SEED)
    await bench.start()
    prm, rng = bench.params, bench.rng
    traffic = RandomTraffic(rng, prm)
    registers = upset_paths(prm)
    seen_states, transitions, events, goods = set(), set(), 0, 0
    resets = upsets = 0
    last_upset = None
    budget = TRAFFIC_CYCLES
    while bench.cycle < budget:
        bench.config.update(random_config(bench))
        kind = rng.choice(["normal", "normal", "storm", "quiet"])
        if kind == "storm":
            traffic.rates.update(fault=0.08, safe_req=0.01, bad_kick=0.1, cmd=0.05, clear=0.02)
            traffic.kick_prob = 0.0
        elif kind == "quiet":
            traffic.rates.update(fault=0.0, safe_req=0.0, bad_kick=0.0, cmd=0.01, clear=0.0)
            traffic.kick_prob = 1.0
        else:
            traffic.rates.update(fault=0.01, safe_req=0.002, bad_kick=0.01, cmd=0.04, clear=0.01)
            traffic.kick_prob = 1.0
        bench.traffic = traffic
        # A storm lasts long enough for REPEAT_LIMIT episodes, each a full safe entry and exit.
        end = bench.cycle + (PHASE_CYCLES if kind != "storm" else
                             max(PHASE_CYCLES, 80 * prm.repeat_limit))
        while bench.cycle < end:
            if prm.tmr_ctrl and rng.random() < 0.03:
                choices = [reg for reg in registers if reg[0] != last_upset]
                path, width = rng.choice(choices)
                bench.upset_next(path, rng.randrange(prm.num_rep), rng.randrange(width))
                last_upset = path
                upsets += 1
            else:
                last_upset = None
            state = bench.model.state
            await bench.step()
            info = bench.model.info
            seen_states.add(state)
            transitions.add((state, bench.model.state))
            events += info.event
            goods += info.good
            if rng.random() < 1 / 2500:
                bench.reset_after_sample()
                await bench.step()
                await bench.reset(rng.randint(1, 3))
                resets += 1
                for name, value in RESET_OUTPUTS.items():
                    assert bench.last[name] == value, f"{name} after reset"
    bench.traffic = None
    wanted = {ST_RUN, ST_ENTRY_RAMP, ST_ENTRY_RESET, ST_SAFE, ST_LATCHED}
    if prm.repeat_limit > 1:
        wanted.add(ST_WARN)
    missing = [STATE_NAMES[state] for state in wanted - seen_states]
    assert not missing, f"random traffic never reached {missing}"
    assert events > 20 and goods > 20, f"{events} events, {goods} good kicks"
    dut._log.info("random traffic: %d cycles, %d events, %d good kicks, %d transitions, "
                  "%d upsets, %d resets", bench.cycle, events, goods, len(transitions), upsets,
                  resets)


@cocotb.test()
async def reset_in_every_state(dut):
    """Reset asserted in every state, once between the sample point and the next edge (the
    asynchronous assertion) and once from a cycle's start, with strobes on the inputs; outputs at
    their reset values in reset and in cycle 0 (the controller held in reset), RUN's outputs
    from cycle 1 (the controller released), then the block runs normally from RUN."""
    bench = Bench(dut, SEED + 1)
    await bench.start()
    prm, rng = bench.params, bench.rng
    top = prm.time_max
    bench.config.update(win_open_ticks=0, timeout_ticks=top, warn_ticks=min(3, top),
                        ramp_ticks=min(3, top), reset_ticks=min(3, top))
    states = [ST_RUN, ST_WARN, ST_ENTRY_RAMP, ST_ENTRY_RESET, ST_SAFE, ST_LATCHED]
    if prm.repeat_limit == 1:
        states.remove(ST_WARN)
    done = []
    for state in states:
        for mid_cycle in (True, False):
            await fresh_run(bench)
            await enter(bench, state)
            # A few cycles into a timed state (RUN has no time to wait out).
            for _ in range(rng.randrange(prm.prescale + 1) if state != ST_RUN else 0):
                if bench.model.state != state:
                    break
                await bench.step()
            assert bench.model.state == state, f"left {STATE_NAMES[state]} before the reset"
            strobes = dict(kick=1, kick_key=bench.model.expected_key, fault_in=prm.fault_mask,
                           cmd_exit=1, cmd_key=prm.exit_key)
            if mid_cycle:
                bench.reset_after_sample()
                await bench.step(strobes)
                await bench.reset(rng.randint(1, 2))
            else:
                bench.rst_n = 0
                bench.queue.append(strobes)
                await bench.reset(rng.randint(1, 2))
            got = await bench.step()
            for name, value in RESET_OUTPUTS.items():
                assert got[name] == value, \
                    f"reset in {STATE_NAMES[state]}, cycle 0: {name} {got[name]}"
            got = await bench.step()
            for name, value in dict(RESET_OUTPUTS, ctrl_rst_n=1).items():
                assert got[name] == value, \
                    f"reset in {STATE_NAMES[state]}, cycle 1: {name} {got[name]}"
            done.append((STATE_NAMES[state], mid_cycle))
    await back_to_run(bench)
    assert len(done) == 2 * len(states)
    dut._log.info("reset in every state: %d resets, %d cycles compared", len(done),
                  bench.compared)
