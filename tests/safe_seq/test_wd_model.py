"""Tests of the safe_seq model alone, against the specification's own examples and rules: the
time base, the kick table around the window, the full safe-entry sequence, the cycle-exact
timing table, cause priority, the cause registers, the repeat latch and the commands."""

import pytest

from safe_seq.wd_model import (CAUSE_FAULT_BASE, CAUSE_NONE, CAUSE_SEQ_ILLEGAL, CAUSE_SW_REQ,
                               CAUSE_WD_EARLY, CAUSE_WD_KEY, CAUSE_WD_TIMEOUT, SEEN_EARLY,
                               SEEN_FAULT_BASE, SEEN_ILLEGAL, SEEN_KEY, SEEN_SW_REQ,
                               SEEN_TIMEOUT, ST_ENTRY_RAMP, ST_ENTRY_RESET, ST_LATCHED, ST_RUN,
                               ST_SAFE, ST_WARN, Inputs, Params, SafeSeqModel)

BIG = 15


def make(**params):
    prm = Params(**params)
    model = SafeSeqModel(prm)
    model.cycle(Inputs(rst_n=0))
    return model


class Driver:
    """Runs the model one cycle at a time with static settings and per-cycle strobes."""

    def __init__(self, model, **config):
        self.model = model
        self.config = dict(win_open_ticks=0, timeout_ticks=BIG, warn_ticks=1, ramp_ticks=1,
                           reset_ticks=1, fault_en=model.params.fault_mask, fault_fatal=0)
        self.config.update(config)
        self.trace = []

    def step(self, **strobes):
        out = self.model.cycle(Inputs(**dict(self.config, **strobes)))
        self.trace.append((out, self.model.info))
        return out

    def run(self, cycles, **strobes):
        return [self.step(**strobes) for _ in range(cycles)]

    def kick(self, key=None):
        prm = self.model.params
        return self.step(kick=1, kick_key=prm.key_a if key is None else key)


def states(outs):
    return [out["seq_state"] for out in outs]


def test_timed_state_length_spec_example():
    """P = 3, a state with T = 2 lasts T*P + 1 = 7 cycles (the time-base example)."""
    model = make(prescale=3, time_w=4)
    drv = Driver(model, warn_ticks=2, timeout_ticks=0)
    drv.step()                              # timeout in cycle 0 of RUN: the fault event
    outs = drv.run(9)
    assert states(outs) == [ST_WARN] * 7 + [ST_ENTRY_RAMP] * 2
    ticks = [info.tick for _, info in drv.trace[1:8]]
    assert ticks == [0, 0, 1, 0, 0, 1, 0]


@pytest.mark.parametrize("k,expected", [(0, "e"), (1, "e"), (2, "e"), (3, "e"), (4, "g"),
                                        (5, "g"), (6, "g"), (7, "g"), (8, "t")])
def test_kick_table_spec_example(k, expected):
    """P = 2, W = 2, T = 4: early up to k = 3, good from 4 to 7, timeout at 8."""
    model = make(prescale=2, time_w=4)
    drv = Driver(model, win_open_ticks=2, timeout_ticks=4)
    drv.run(k)
    drv.kick()
    info = drv.trace[-1][1]
    got = "e" if info.early else "g" if info.good else "t" if info.timeout else "?"
    assert got == expected
    assert info.event == (expected != "g")
    if expected == "t":
        assert info.code == CAUSE_WD_TIMEOUT and model.key_sel == 0
    if expected == "g":
        assert model.key_sel == 1 and info.restart and model.state == ST_RUN
    if expected == "e":
        assert info.code == CAUSE_WD_EARLY and model.key_sel == 0


def test_full_sequence_spec_example():
    """P = 2, Tw = Tr = Ts = 1, HV on, a fault in cycle 0, an exit command in cycle 12."""
    model = make(prescale=2, time_w=4)
    drv = Driver(model)
    drv.step(cmd_hv_on=1, cmd_key=model.params.hv_key)
    drv.run(3)
    assert drv.trace[-1][0]["hv_en"] == 1
    outs = [drv.step(fault_in=1)]
    for cycle in range(1, 14):
        strobes = dict(cmd_exit=1, cmd_key=model.params.exit_key) if cycle == 12 else {}
        outs.append(drv.step(**strobes))
    assert states(outs) == [ST_RUN] + [ST_WARN] * 3 + [ST_ENTRY_RAMP] * 3 + \
        [ST_ENTRY_RESET] * 3 + [ST_SAFE] * 3 + [ST_RUN]
    assert [out["warn"] for out in outs] == [0, 1, 1, 1] + [0] * 10
    assert [out["hv_en"] for out in outs] == [1] * 4 + [0] * 10
    assert [out["readout_en"] for out in outs] == [1] * 7 + [0] * 6 + [1]
    assert [out["ctrl_rst_n"] for out in outs] == [1] * 7 + [0] * 3 + [1] * 4
    assert [out["last_cause"] for out in outs] == [0] + [CAUSE_FAULT_BASE] * 13
    assert outs[-1]["repeat_count"] == 1 and model.key_sel == 0


@pytest.mark.parametrize("prescale,tw,tr,ts", [(1, 0, 0, 0), (3, 2, 1, 4), (2, 0, 3, 0),
                                               (5, 1, 0, 2)])
def test_cycle_exact_timing_table(prescale, tw, tr, ts):
    model = make(prescale=prescale, time_w=4)
    drv = Driver(model, warn_ticks=tw, ramp_ticks=tr, reset_ticks=ts)
    drv.step(cmd_hv_on=1, cmd_key=model.params.hv_key)
    drv.run(2)
    outs = [drv.step(safe_req=1)]           # cycle c = 0
    outs += drv.run(tw * prescale + tr * prescale + ts * prescale + 6)
    entry = 2 + tw * prescale
    reset_start = entry + tr * prescale + 1
    safe = reset_start + ts * prescale + 1
    for cycle, out in enumerate(outs):
        assert out["warn"] == int(1 <= cycle < entry), cycle
        assert out["hv_en"] == int(cycle < entry), cycle
        assert out["readout_en"] == int(cycle < reset_start), cycle
        assert out["ctrl_rst_n"] == int(not reset_start <= cycle < safe), cycle
    assert outs[safe]["seq_state"] == ST_SAFE and outs[safe - 1]["seq_state"] == ST_ENTRY_RESET


def test_priority_and_seen_bits():
    model = make(prescale=1, time_w=4, num_fault=4)
    drv = Driver(model, timeout_ticks=0, fault_en=0b1010)
    drv.step(fault_in=0b1111, safe_req=1)   # timeout, faults 1 and 3 (0 and 2 disabled)
    info = drv.trace[-1][1]
    assert info.code == CAUSE_FAULT_BASE + 1
    assert info.cause_set == (1 << SEEN_TIMEOUT) | (1 << SEEN_SW_REQ) | \
        (0b1010 << SEEN_FAULT_BASE)
    out = drv.step()
    assert out["first_cause"] == out["last_cause"] == CAUSE_FAULT_BASE + 1
    assert out["fault_count"] == 1 and out["cause_seen"] == info.cause_set


def test_watchdog_causes_priority_over_request():
    model = make(prescale=1, time_w=4)
    drv = Driver(model, win_open_ticks=3, timeout_ticks=5)
    drv.step(kick=1, kick_key=model.params.key_a, safe_req=1)
    assert drv.trace[-1][1].code == CAUSE_WD_EARLY
    assert drv.trace[-1][1].cause_set == (1 << SEEN_EARLY) | (1 << SEEN_SW_REQ)
    model = make(prescale=1, time_w=4)
    drv = Driver(model, win_open_ticks=0, timeout_ticks=5)
    drv.step(kick=1, kick_key=0x1234)
    assert drv.trace[-1][1].code == CAUSE_WD_KEY
    assert drv.trace[-1][1].cause_set == 1 << SEEN_KEY
    drv.step(safe_req=1)
    assert drv.trace[-1][1].code == CAUSE_SW_REQ


def test_cause_clear_with_event_same_cycle():
    model = make(prescale=1, time_w=4, count_w=2)
    drv = Driver(model, warn_ticks=BIG)
    drv.step(fault_in=0b100)
    for _ in range(5):
        drv.step(kick=1, kick_key=0x0001)   # wrong key in WARN: events
    out = drv.step()
    assert out["fault_count"] == 3 and out["first_cause"] == CAUSE_FAULT_BASE + 2
    assert out["last_cause"] == CAUSE_WD_KEY
    drv.step(cause_clr=1, kick=1, kick_key=0x0002)
    out = drv.step()
    assert out["fault_count"] == 1 and out["first_cause"] == out["last_cause"] == CAUSE_WD_KEY
    assert out["cause_seen"] == 1 << SEEN_KEY
    drv.step(cause_clr=1)
    out = drv.step()
    assert (out["fault_count"], out["first_cause"], out["last_cause"], out["cause_seen"]) == \
        (0, CAUSE_NONE, CAUSE_NONE, 0)


def test_repeat_latch_and_ground():
    """REPEAT_LIMIT = 2: an episode, exit, a second episode before any good kick: ENTRY_RAMP at
    once (no WARN), LATCHED with the controller in reset until a ground command."""
    model = make(prescale=1, time_w=4, repeat_limit=2)
    prm = model.params
    drv = Driver(model, warn_ticks=0, ramp_ticks=0, reset_ticks=0)
    drv.step(safe_req=1)
    outs = drv.run(4)
    assert states(outs) == [ST_WARN, ST_ENTRY_RAMP, ST_ENTRY_RESET, ST_SAFE]
    drv.step(cmd_exit=1, cmd_key=prm.exit_key)
    assert drv.step()["seq_state"] == ST_RUN
    drv.step(fault_in=1)
    outs = drv.run(5)
    assert states(outs) == [ST_ENTRY_RAMP, ST_ENTRY_RESET, ST_LATCHED, ST_LATCHED, ST_LATCHED]
    assert all(out["ctrl_rst_n"] == 0 for out in outs[1:])
    assert outs[-1]["repeat_count"] == 2
    drv.step(cmd_exit=1, cmd_key=prm.exit_key)
    drv.step(cmd_ground=1, cmd_key=prm.exit_key)
    drv.step(cmd_ground=1, cmd_key=prm.ground_key)
    out = drv.step()
    assert out["seq_state"] == ST_SAFE and out["ctrl_rst_n"] == 1 and out["repeat_count"] == 0


def test_good_kick_clears_repeat():
    model = make(prescale=1, time_w=4, repeat_limit=2)
    drv = Driver(model, warn_ticks=BIG)
    drv.step(fault_in=1)
    assert drv.step()["repeat_count"] == 1
    drv.kick()                              # recovering good kick in WARN
    out = drv.step()
    assert out["seq_state"] == ST_RUN and out["repeat_count"] == 0 and model.key_sel == 1


def test_fatal_warn_runs_on():
    model = make(prescale=1, time_w=4)
    drv = Driver(model, warn_ticks=3, fault_fatal=0b10)
    drv.step(fault_in=0b10)
    drv.kick()                              # WARN cycle 0 of 4: good, but fatal
    outs = drv.run(4)
    assert states(outs) == [ST_WARN, ST_WARN, ST_WARN, ST_ENTRY_RAMP]
    assert outs[0]["repeat_count"] == 0


def test_kick_in_warn_last_cycle_wins():
    model = make(prescale=1, time_w=4)
    drv = Driver(model, warn_ticks=2)
    drv.step(safe_req=0, fault_in=1)
    drv.run(2)
    drv.kick()                              # WARN's last cycle (step = 2)
    assert drv.step()["seq_state"] == ST_RUN


def test_hv_command_rules():
    model = make(prescale=1, time_w=4)
    prm = model.params
    drv = Driver(model, warn_ticks=BIG)
    drv.step(cmd_hv_on=1, cmd_key=prm.exit_key)
    assert drv.step()["hv_en"] == 0
    drv.step(cmd_hv_on=1, cmd_key=prm.hv_key, fault_in=1)   # refused with an event
    out = drv.step()
    assert out["hv_en"] == 0 and out["seq_state"] == ST_WARN
    drv.step(cmd_hv_on=1, cmd_key=prm.hv_key)               # refused in WARN
    assert drv.step()["hv_en"] == 0
    drv.kick()
    drv.step(cmd_hv_on=1, cmd_key=prm.hv_key)
    out = drv.step()
    assert out["hv_en"] == 1 and out["seq_state"] == ST_RUN


def test_illegal_state():
    """Planted in SAFE: the outputs stay SAFE's in that cycle, ENTRY_RAMP's from the next."""
    model = make(prescale=1, time_w=4, repeat_limit=2)
    drv = Driver(model, warn_ticks=0, ramp_ticks=0, reset_ticks=0)
    drv.step(safe_req=1)
    assert states(drv.run(4)) == [ST_WARN, ST_ENTRY_RAMP, ST_ENTRY_RESET, ST_SAFE]
    model.load("u_seq.u_state_tmr", 6)
    out = drv.step()
    assert out["seq_state"] == 6 and (out["hv_en"], out["readout_en"], out["ctrl_rst_n"]) == \
        (0, 0, 1)
    info = drv.trace[-1][1]
    assert info.code == CAUSE_SEQ_ILLEGAL and info.cause_set == 1 << SEEN_ILLEGAL
    out = drv.step()
    assert out["seq_state"] == ST_ENTRY_RAMP and (out["readout_en"], out["ctrl_rst_n"]) == \
        (1, 1)
    assert states(drv.run(2)) == [ST_ENTRY_RESET, ST_SAFE]


def test_counter_saturates():
    model = make(prescale=1, time_w=4, count_w=3)
    drv = Driver(model, warn_ticks=BIG)
    drv.step(fault_in=1)
    for _ in range(10):
        drv.step(fault_in=1)
    assert drv.step()["fault_count"] == 7


def controls(out):
    return {name: out[name] for name in ("hv_en", "readout_en", "ctrl_rst_n", "warn")}


# The specification's reset values of the four registered outputs ("Ports", "Reset"), and RUN's
# row of the output table with the high voltage off.
RESET_CONTROLS = dict(hv_en=0, readout_en=1, ctrl_rst_n=0, warn=0)
RUN_CONTROLS = dict(hv_en=0, readout_en=1, ctrl_rst_n=1, warn=0)


def test_reset_holds_controller_through_cycle_zero():
    """In reset and in cycle 0 the controller is held in reset, readout on, high voltage and
    warning off; ctrl_rst_n is high from cycle 1, RUN's row."""
    model = make(prescale=1, time_w=4)
    for _ in range(3):
        assert controls(model.cycle(Inputs(rst_n=0))) == RESET_CONTROLS
    drv = Driver(model)
    outs = drv.run(4)
    assert controls(outs[0]) == RESET_CONTROLS and outs[0]["seq_state"] == ST_RUN
    assert all(controls(out) == RUN_CONTROLS for out in outs[1:])


@pytest.mark.parametrize("after_sample", [False, True])
def test_reset_in_latched_and_entry_reset(after_sample):
    """Reset in ENTRY_RESET and in LATCHED, before or after the cycle's sample point: the
    readout goes on at once, ctrl_rst_n stays low through reset and cycle 0 and is high from
    cycle 1."""
    for target in (ST_ENTRY_RESET, ST_LATCHED):
        model = make(prescale=1, time_w=4, repeat_limit=2)
        prm = model.params
        drv = Driver(model, warn_ticks=0, ramp_ticks=0, reset_ticks=0)
        drv.step(fault_in=1)
        for _ in range(12):
            if model.state == target:
                break
            if model.state == ST_SAFE:
                drv.step(cmd_exit=1, cmd_key=prm.exit_key)
                drv.step(fault_in=1)
            else:
                drv.step()
        assert model.state == target
        inputs = Inputs(**drv.config)
        if after_sample:
            out = model.cycle(inputs, reset_after_sample=True)
            assert out["seq_state"] == target and out["ctrl_rst_n"] == 0 and \
                out["readout_en"] == 0
        else:
            inputs.rst_n = 0
            assert controls(model.cycle(inputs)) == RESET_CONTROLS
        assert controls(model.cycle(Inputs(rst_n=0))) == RESET_CONTROLS
        outs = drv.run(3)
        assert controls(outs[0]) == RESET_CONTROLS, target
        assert [out["ctrl_rst_n"] for out in outs] == [0, 1, 1], target
        assert all(out["seq_state"] == ST_RUN for out in outs)
