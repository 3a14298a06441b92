"""Stimulus for the safe_seq benches: kicks, commands and faults as per-cycle pin sets, the
routes that take the block into each sequencer state, and random kick, fault and command
traffic. Timing decisions read the model's state (where a segment is), never the design's."""

from safe_seq.wd_model import KEY_MASK, ST_LATCHED, ST_RUN, ST_SAFE, ST_WARN, STATE_NAMES

# A key that is none of the block's keys, nor 0 or all ones.
STRAY_KEYS = (0x0001, 0x1234, 0xFFFE, 0x8000)


def kick(key):
    return dict(kick=1, kick_key=key & KEY_MASK)


def cmd(name, key):
    """name: "exit", "hv_on" or "ground"."""
    return {f"cmd_{name}": 1, "cmd_key": key & KEY_MASK}


def exit_cmd(prm):
    return cmd("exit", prm.exit_key)


def hv_cmd(prm):
    return cmd("hv_on", prm.hv_key)


def ground_cmd(prm):
    return cmd("ground", prm.ground_key)


def fault(vector):
    return dict(fault_in=vector)


def other_key(prm, key, rng):
    """A key other than key: the other kick key, a command key or a stray value."""
    choices = [k for k in prm.keys() + list(STRAY_KEYS) if k != key]
    choices.append(key ^ (1 << rng.randrange(16)))
    return rng.choice(choices)


def segment_cycle(bench):
    """Cycle number k that the coming cycle has in the current segment (model's view)."""
    return bench.model.segment_cycle


def window_open_cycle(bench):
    prm, cfg = bench.params, bench.config
    return cfg["win_open_ticks"] * prm.prescale


def timeout_cycle(bench):
    prm, cfg = bench.params, bench.config
    return cfg["timeout_ticks"] * prm.prescale


async def idle_until_k(bench, k):
    """Idle cycles until the coming cycle is cycle k of the current segment."""
    while segment_cycle(bench) < k:
        await bench.step()
    assert segment_cycle(bench) == k, f"segment already at {segment_cycle(bench)}, wanted {k}"


async def good_kick(bench, at=None):
    """A good kick in RUN (in the window, at segment cycle `at` if given, else its first cycle)
    or in WARN (at once). Returns the outputs of the kick's cycle."""
    model = bench.model
    assert model.state in (ST_RUN, ST_WARN), f"good kick asked in {STATE_NAMES[model.state]}"
    if model.state == ST_RUN:
        open_k, timeout_k = window_open_cycle(bench), timeout_cycle(bench)
        assert open_k < timeout_k, "the window never opens"
        await idle_until_k(bench, max(open_k, segment_cycle(bench)) if at is None else at)
    key = model.expected_key
    got = await bench.step(kick(key))
    assert bench.model.info.good, "the kick was not good in the model"
    return got


async def enter(bench, state, hv=True):
    """From RUN (no fault pending) until the coming cycle is the first of state, by the ordinary
    route: a software request for WARN and SAFE_ENTRY, no exit in SAFE, and REPEAT_LIMIT episodes
    for LATCHED. hv: switch high voltage on first. The outputs are compared all along."""
    prm = bench.params
    model = bench.model
    if model.state != ST_RUN:
        raise AssertionError(f"enter() starts in RUN, not {STATE_NAMES[model.state]}")
    if hv and not model.hv_on:
        await bench.step(hv_cmd(prm))
    if state == ST_RUN:
        return
    if state == ST_SAFE and prm.repeat_limit == 1:
        # Every episode ends latched: SAFE only through the ground command.
        await enter(bench, ST_LATCHED, hv=False)
        await bench.step(ground_cmd(prm))
        return
    if state == ST_LATCHED:
        for _ in range(prm.repeat_limit):
            if model.state == ST_SAFE:
                await bench.step(exit_cmd(prm))
            await bench.step(dict(safe_req=1))
            await until_state(bench, (ST_SAFE, ST_LATCHED))
        assert model.state == ST_LATCHED, f"not latched after {prm.repeat_limit} episodes"
        return
    if model.repeat + 1 >= prm.repeat_limit and prm.repeat_limit > 1:
        await good_kick(bench)                  # clears the count: this episode must not latch
    if state == ST_WARN and prm.repeat_limit == 1:
        raise AssertionError("WARN asked with a repeat limit of 1")
    await bench.step(dict(safe_req=1))
    await until_state(bench, (state,))


async def until_state(bench, states, limit=None):
    """Idle cycles until the coming cycle is in one of states (the model's next state)."""
    for _ in range(limit or wait_limit(bench)):
        if bench.model.state in states:
            return
        await bench.step()
    raise AssertionError(f"cycle {bench.cycle}: {[STATE_NAMES[s] for s in states]} not "
                         "reached")


async def fresh_run(bench):
    """Back in RUN and at cycle 0 of a new segment (a good kick if the segment has begun and its
    window opens, else a timeout and a recovery)."""
    for _ in range(4):
        await back_to_run(bench)
        if bench.model.segment_cycle == 0:
            return
        if window_open_cycle(bench) < timeout_cycle(bench) and \
                segment_cycle(bench) < timeout_cycle(bench):
            await good_kick(bench)
        else:
            await until_state(bench, tuple(s for s in STATE_NAMES if s != ST_RUN))
    raise AssertionError("no fresh RUN segment")


def wait_limit(bench):
    """Cycles in which any chain of timed states must have ended (the bench's cycle watchdog)."""
    prm = bench.params
    return 4 * (prm.time_max + 1) * prm.prescale + 16


async def back_to_run(bench):
    """From any state back to RUN by the ordinary route: wait out timed states, a recovering
    good kick in WARN when it can recover, ground in LATCHED, exit in SAFE."""
    prm = bench.params
    model = bench.model
    for _ in range(8):
        if model.state == ST_RUN:
            return
        if model.state == ST_WARN and not model.fatal:
            await good_kick(bench)
        elif model.state == ST_LATCHED:
            await bench.step(ground_cmd(prm))
        elif model.state == ST_SAFE:
            await bench.step(exit_cmd(prm))
        else:
            await until_state(bench, (ST_SAFE, ST_LATCHED))
    assert model.state == ST_RUN, f"not back in RUN: {STATE_NAMES[model.state]}"


class RandomTraffic:
    """Random kick, fault and command traffic, one pin set per cycle. Most kicks come inside
    the window with the expected key, so that RUN lasts; the rest are early, late, wrongly
    keyed or repeated. Commands come with their own key, another key or a stray one; faults on
    random inputs, several at a time; cause clears now and then."""

    def __init__(self, rng, prm, rates=None):
        self.rng = rng
        self.prm = prm
        self.rates = dict(fault=0.01, safe_req=0.003, bad_kick=0.01, cmd=0.04, clear=0.01,
                          stray=0.02)
        self.rates.update(rates or {})
        self.kick_prob = 1.0            # chance that a RUN segment gets its good kick
        self.kick_at = None

    def __call__(self, bench):
        rng, prm, model, rates = self.rng, self.prm, bench.model, self.rates
        pins = {}
        state = model.state
        k = model.segment_cycle
        if state == ST_RUN:
            if model.segment_cycle == 0 or self.kick_at is None:
                low, high = window_open_cycle(bench), timeout_cycle(bench)
                self.kick_at = rng.randrange(low, high) if high > low and \
                    rng.random() < self.kick_prob else None
            if self.kick_at is not None and k == self.kick_at:
                pins.update(kick(model.expected_key))
        elif state == ST_WARN and not model.fatal and rng.random() < 0.2 * self.kick_prob:
            pins.update(kick(model.expected_key))
        if rng.random() < rates["bad_kick"]:
            pins.update(kick(rng.choice([model.expected_key, other_key(prm, model.expected_key,
                                                                      rng)])))
        if rng.random() < rates["fault"]:
            pins["fault_in"] = rng.getrandbits(prm.num_fault) or 1
        if rng.random() < rates["stray"]:
            pins["fault_in"] = pins.get("fault_in", 0) | rng.getrandbits(prm.num_fault)
        if rng.random() < rates["safe_req"]:
            pins["safe_req"] = 1
        if rng.random() < rates["clear"]:
            pins["cause_clr"] = 1
        if state in (ST_SAFE, ST_LATCHED) and rng.random() < 0.1:
            # The command of the state with its key half of the time, so that SAFE and LATCHED
            # are left after some twenty cycles; else any command with any key.
            name = "exit" if state == ST_SAFE else "ground"
            key = prm.exit_key if state == ST_SAFE else prm.ground_key
            if rng.random() < 0.5:
                name = rng.choice([name, "exit", "ground", "hv_on"])
                key = rng.choice(prm.keys() + list(STRAY_KEYS))
            pins.update(cmd(name, key))
        elif rng.random() < rates["cmd"]:
            name = rng.choice(["exit", "hv_on", "ground"])
            key = rng.choice(prm.keys() + [rng.getrandbits(16)])
            pins.update(cmd(name, key))
        return pins
