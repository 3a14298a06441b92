"""safe_seq directed tests: reset values, kicks around the window and the timeout, key
alternation, every fault input with and without its enable and in both classes, several causes
in one cycle, the software request, the safe-entry sequence with every edge at its cycle, the
exit, high-voltage and ground commands, the repeat latch, the cause registers and the counter's
saturation, times at 0, 1 and their maxima. The bench compares every output with the model in
every cycle; each test also checks the specification's values directly."""

import cocotb
from cocotb.triggers import Timer

from safe_seq.wd_bench import Bench, start_clock
from safe_seq.wd_model import (CAUSE_FAULT_BASE, CAUSE_NONE, CAUSE_SW_REQ, CAUSE_WD_EARLY,
                               CAUSE_WD_KEY, CAUSE_WD_TIMEOUT, SEEN_EARLY, SEEN_FAULT_BASE,
                               SEEN_KEY, SEEN_SW_REQ, SEEN_TIMEOUT, ST_ENTRY_RAMP,
                               ST_ENTRY_RESET, ST_LATCHED, ST_RUN, ST_SAFE, ST_WARN,
                               STATE_NAMES)
from safe_seq.wd_stim import (STRAY_KEYS, back_to_run, cmd, enter, exit_cmd, fresh_run,
                              good_kick, ground_cmd, hv_cmd, idle_until_k, kick, until_state,
                              wait_limit)

SEED = 17
# The specification's reset values ("Ports", "Reset"): the controller held in reset, through
# reset and cycle 0; from cycle 1 RUN's row, the controller released.
RESET_OUTPUTS = dict(hv_en=0, readout_en=1, ctrl_rst_n=0, warn=0, seq_state=ST_RUN,
                     repeat_count=0, first_cause=0, last_cause=0, cause_seen=0, fault_count=0)
RUN_OUTPUTS = dict(RESET_OUTPUTS, ctrl_rst_n=1)


async def new_bench(dut, seed, **config):
    bench = Bench(dut, seed)
    bench.config.update(config)
    await bench.start()
    return bench


def expect(got, where, **values):
    wrong = {name: (got[name], value) for name, value in values.items() if got[name] != value}
    assert not wrong, f"{where}: (got, specified) {wrong}"


async def classify(bench, pins):
    """Drives pins with cause_clr in the same cycle and returns (outputs of the next cycle,
    state before): the cause registers then hold exactly this cycle's event."""
    state = bench.model.state
    await bench.step(dict(pins, cause_clr=1))
    got = await bench.step()
    return got, state


@cocotb.test()
async def reset_values(dut):
    """From random flop values: every output at its reset value while rst_n is low (strobes and
    faults driven all the while) and in cycle 0 after release, the controller held in reset;
    from cycle 1 RUN's outputs, the controller released."""
    bench = Bench(dut, SEED)
    prm = bench.params
    # A real falling edge of rst_n, as from a reset controller: the asynchronous reset.
    bench.in_handles["rst_n"].value = 1
    await Timer(1, "ns")
    bench.in_handles["rst_n"].value = 0
    for name, value in bench.idle_pins().items():
        bench.in_handles[name].value = value
    await Timer(5, "ns")
    got = {name: int(handle.value) for name, handle in bench.out_handles.items()}
    expect(got, "before the first clock edge", **RESET_OUTPUTS)
    await start_clock(dut)
    rng = bench.rng
    for _ in range(6):
        got = await bench.step(dict(kick=1, kick_key=rng.choice(prm.keys()),
                                    fault_in=rng.getrandbits(prm.num_fault), safe_req=1,
                                    cmd_key=rng.choice(prm.keys()), cmd_exit=1, cmd_hv_on=1,
                                    cmd_ground=1, cause_clr=rng.getrandbits(1)))
        expect(got, "in reset", **RESET_OUTPUTS)
    bench.rst_n = 1
    bench.config["timeout_ticks"] = prm.time_max
    cycles = min(8, prm.time_max * prm.prescale)
    assert cycles >= 2, "the timeout leaves fewer than two cycles after release"
    for cycle in range(cycles):
        got = await bench.step()
        expect(got, f"cycle {cycle} after release", **(RESET_OUTPUTS if cycle == 0 else
                                                         RUN_OUTPUTS))
    dut._log.info("reset values: %d cycles compared", bench.compared)


def window_cases(prm):
    """(W, T) pairs: window and timeout at 0, 1, 2 and their maximum, open and never open."""
    top = prm.time_max
    values = sorted({0, 1, min(2, top), min(3, top), top, max(top - 1, 0)})
    pairs = [(w, t) for w in values for t in values]
    if prm.time_max > 15 and prm.prescale > 1:
        pairs = [(w, t) for w, t in pairs if t * prm.prescale <= 200]
    elif prm.time_max > 15:
        # Times at the maximum are times_at_maximum's: the last window cycle, W = T and the
        # timeout, each once.
        pairs = [(w, t) for w, t in pairs if t <= 300]
    return pairs


@cocotb.test()
async def window_edges(dut):
    """Kicks one tick before, one cycle before, at and one tick after the window opens, one tick
    before, in the last cycle before and in the cycle of the timeout, for window and timeout at
    0, 1, 2 and their maximum: early below W*P, good from W*P to T*P - 1, and at T*P the timeout
    with the kick ignored (the key stays)."""
    bench = await new_bench(dut, SEED + 1, warn_ticks=0)
    prm = bench.params
    P = prm.prescale
    checked = {"early": 0, "good": 0, "timeout": 0}
    for win, tout in window_cases(prm):
        bench.config.update(win_open_ticks=win, timeout_ticks=tout)
        ks = sorted({k for k in (win * P - P, win * P - 1, win * P, win * P + P, tout * P - P,
                                 tout * P - 1, tout * P) if 0 <= k <= tout * P})
        for k in ks:
            await fresh_run(bench)
            assert bench.model.segment_cycle == 0
            await idle_until_k(bench, k)
            key_before = bench.model.key_sel
            expected_key = bench.model.expected_key
            repeat = bench.model.repeat
            got, _ = await classify(bench, kick(expected_key))
            where = f"W={win} T={tout} kick at k={k}"
            if k >= tout * P:
                expect(got, where, first_cause=CAUSE_WD_TIMEOUT, last_cause=CAUSE_WD_TIMEOUT,
                       cause_seen=1 << SEEN_TIMEOUT, fault_count=1)
                assert bench.model.key_sel == key_before, f"{where}: key changed"
                checked["timeout"] += 1
            elif k < win * P:
                expect(got, where, first_cause=CAUSE_WD_EARLY, last_cause=CAUSE_WD_EARLY,
                       cause_seen=1 << SEEN_EARLY, fault_count=1)
                checked["early"] += 1
            else:
                expect(got, where, seq_state=ST_RUN, first_cause=CAUSE_NONE, fault_count=0,
                       repeat_count=0)
                assert bench.model.key_sel != key_before, f"{where}: key did not change"
                checked["good"] += 1
            if k >= tout * P or k < win * P:
                next_state = ST_ENTRY_RAMP if repeat + 1 >= prm.repeat_limit else ST_WARN
                expect(got, where, seq_state=next_state)
    assert all(checked.values()), checked
    dut._log.info("window edges: %s, %d cycles compared", checked, bench.compared)


@cocotb.test()
async def key_alternation(dut):
    """KEY_A first after reset: KEY_B first is a wrong key; then A, B, A, B good; a repeated
    key, a stray key and a command key are wrong keys, wherever the kick falls (an early kick
    with a wrong key is a wrong key, not early); a faulty kick leaves the expected key; after a
    safe exit KEY_A comes first again."""
    bench = await new_bench(dut, SEED + 2, win_open_ticks=int(dut_time_max(dut) > 1),
                            timeout_ticks=min(6, dut_time_max(dut)),
                            warn_ticks=min(2, dut_time_max(dut)))
    prm = bench.params
    P = prm.prescale
    model = bench.model
    open_k = bench.config["win_open_ticks"] * P
    await idle_until_k(bench, open_k)
    got, _ = await classify(bench, kick(prm.key_b))
    expect(got, "KEY_B first after reset", last_cause=CAUSE_WD_KEY, cause_seen=1 << SEEN_KEY)
    assert model.key_sel == 0
    await back_to_run(bench)
    # The recovering kick in WARN was KEY_A: KEY_B now, then A, B, A.
    for expected in (prm.key_b, prm.key_a, prm.key_b, prm.key_a):
        assert model.expected_key == expected
        count = bench.last["fault_count"]
        await good_kick(bench)
        got = await bench.step()
        expect(got, "good kick", seq_state=ST_RUN, fault_count=count)
    # The other kick key is the one used last: kicking with it repeats the key.
    for name, at in (("repeated key", open_k), ("stray key", open_k), ("exit key", open_k),
                     ("wrong key early", 0)):
        await fresh_run(bench)
        repeated = prm.key_b if model.key_sel == 0 else prm.key_a
        key = {"stray key": STRAY_KEYS[1], "exit key": prm.exit_key}.get(name, repeated)
        expected_before = model.expected_key
        assert key != expected_before
        await idle_until_k(bench, at)
        got, _ = await classify(bench, kick(key))
        expect(got, name, last_cause=CAUSE_WD_KEY, cause_seen=1 << SEEN_KEY)
        assert model.expected_key == expected_before, f"{name}: expected key changed"
    # Through SAFE: KEY_A first again, whatever was expected before.
    await back_to_run(bench)
    if model.key_sel == 0:
        await good_kick(bench)
    assert model.expected_key == prm.key_b
    await enter(bench, ST_SAFE, hv=False)
    await bench.step(exit_cmd(prm))
    await bench.step()
    assert model.state == ST_RUN and model.expected_key == prm.key_a
    await idle_until_k(bench, max(open_k, model.segment_cycle))
    got, _ = await classify(bench, kick(prm.key_b))
    expect(got, "KEY_B first after a safe exit", last_cause=CAUSE_WD_KEY)
    await back_to_run(bench)
    dut._log.info("key alternation: %d cycles compared", bench.compared)


def dut_time_max(dut):
    return (1 << len(dut.timeout_ticks)) - 1


@cocotb.test()
async def fault_inputs(dut):
    """Every fault input: disabled it is no fault; enabled and recoverable a good kick in WARN
    returns to RUN; enabled and non-recoverable the warning runs on to SAFE_ENTRY in spite of the
    kick. Cause code 16 + i and seen bit 5 + i. Disabled inputs stay unseen in WARN too."""
    bench = await new_bench(dut, SEED + 3, win_open_ticks=0,
                            timeout_ticks=dut_time_max(dut), warn_ticks=min(3, dut_time_max(dut)))
    prm = bench.params
    model = bench.model
    everything = prm.fault_mask
    for index in range(prm.num_fault):
        bit = 1 << index
        # Disabled: no event.
        await fresh_run(bench)
        bench.config.update(fault_en=everything & ~bit, fault_fatal=0)
        got, _ = await classify(bench, dict(fault_in=bit))
        expect(got, f"fault {index} disabled", seq_state=ST_RUN, fault_count=0,
               last_cause=CAUSE_NONE)
        for fatal in (0, 1):
            await fresh_run(bench)
            bench.config.update(fault_en=everything if index % 2 else bit,
                                fault_fatal=bit if fatal else 0)
            repeat = model.repeat
            got, _ = await classify(bench, dict(fault_in=bit))
            where = f"fault {index} {'non-recoverable' if fatal else 'recoverable'}"
            latch = repeat + 1 >= prm.repeat_limit
            expect(got, where, first_cause=CAUSE_FAULT_BASE + index,
                   last_cause=CAUSE_FAULT_BASE + index, cause_seen=1 << (SEEN_FAULT_BASE + index),
                   fault_count=1, seq_state=ST_ENTRY_RAMP if latch else ST_WARN)
            if latch:
                continue
            # A good kick in WARN, with the input high again but disabled: not seen.
            await bench.step(dict(kick(model.expected_key), fault_in=bit,
                                  fault_en=everything & ~bit))
            got = await bench.step()
            expect(got, where + ", kick in WARN", fault_count=1,
                   seq_state=ST_WARN if fatal else ST_RUN, repeat_count=0)
            if fatal:
                await bench.run_until(lambda got: got["seq_state"] == ST_ENTRY_RAMP,
                                      limit=wait_limit(bench), what="SAFE_ENTRY")
    bench.config.update(fault_en=everything, fault_fatal=0)
    await back_to_run(bench)
    dut._log.info("fault inputs: %d cycles compared", bench.compared)


@cocotb.test()
async def several_faults_one_cycle(dut):
    """Several causes in one cycle are one event: every one in cause_seen, the highest-priority
    code in first and last cause (fault inputs by index, then timeout, wrong key, early,
    software request), the counter up by one, non-recoverable if any is."""
    bench = await new_bench(dut, SEED + 4, win_open_ticks=int(dut_time_max(dut) > 1), timeout_ticks=min(5, dut_time_max(
        dut)), warn_ticks=min(2, dut_time_max(dut)))
    prm = bench.params
    model = bench.model
    rng = bench.rng
    for trial in range(24):
        await back_to_run(bench)
        if model.segment_cycle:
            await good_kick(bench)
        enables = rng.getrandbits(prm.num_fault)
        faults = rng.getrandbits(prm.num_fault) | (1 << rng.randrange(prm.num_fault))
        fatal = rng.getrandbits(prm.num_fault) if trial % 3 else 0
        bench.config.update(fault_en=enables, fault_fatal=fatal)
        pins = dict(fault_in=faults, safe_req=trial % 4 == 1)
        kind = trial % 3
        if kind == 1:
            pins.update(kick(model.expected_key))       # early, or good with W = 0
            if bench.config["win_open_ticks"] == 0:
                kind = 0
        elif kind == 2:
            pins.update(kick(STRAY_KEYS[0]))           # wrong key
        seen_faults = faults & enables
        got, _ = await classify(bench, pins)
        seen = (seen_faults << SEEN_FAULT_BASE) | (int(bool(pins["safe_req"])) << SEEN_SW_REQ)
        seen |= {1: 1 << SEEN_EARLY, 2: 1 << SEEN_KEY}.get(kind, 0)
        if seen_faults:
            code = CAUSE_FAULT_BASE + (seen_faults & -seen_faults).bit_length() - 1
        else:
            code = {1: CAUSE_WD_EARLY, 2: CAUSE_WD_KEY}.get(kind, CAUSE_SW_REQ if
                                                         pins["safe_req"] else CAUSE_NONE)
        where = f"trial {trial}: faults {faults:#x} enables {enables:#x} pins {pins}"
        expect(got, where, cause_seen=seen, first_cause=code, last_cause=code,
               fault_count=int(seen != 0))
        if seen and got["seq_state"] == ST_WARN:
            non_recoverable = bool(seen_faults & fatal) or bool(pins["safe_req"])
            await bench.step(kick(model.expected_key))
            got = await bench.step()
            expect(got, where + ", kick in WARN",
                   seq_state=ST_WARN if non_recoverable else ST_RUN)
    bench.config.update(fault_en=prm.fault_mask, fault_fatal=0)
    await back_to_run(bench)
    dut._log.info("several faults: %d cycles compared", bench.compared)


@cocotb.test()
async def safe_request(dut):
    """The software request: non-recoverable in RUN and in WARN (a recoverable warning that sees
    it no longer recovers); ignored in SAFE_ENTRY, SAFE and LATCHED."""
    bench = await new_bench(dut, SEED + 5, win_open_ticks=0, timeout_ticks=dut_time_max(dut),
                            warn_ticks=min(4, dut_time_max(dut)))
    prm = bench.params
    model = bench.model
    if prm.repeat_limit > 1:
        got, _ = await classify(bench, dict(safe_req=1))
        expect(got, "request in RUN", last_cause=CAUSE_SW_REQ, cause_seen=1 << SEEN_SW_REQ,
               seq_state=ST_WARN)
        await bench.step(kick(model.expected_key))
        expect(await bench.step(), "kick after a request", seq_state=ST_WARN, repeat_count=0)
        await bench.run_until(lambda got: got["seq_state"] == ST_SAFE, limit=wait_limit(bench),
                              what="SAFE")
        await bench.step(exit_cmd(prm))
        await bench.step()
        # Recoverable warning, then the request in WARN.
        await bench.step(dict(fault_in=1))
        await bench.step(dict(safe_req=1))
        await bench.step(kick(model.expected_key))
        expect(await bench.step(), "kick after a request in WARN", seq_state=ST_WARN,
               last_cause=CAUSE_SW_REQ)
    if model.state == ST_RUN:
        await bench.step(dict(safe_req=1))
    else:
        await until_state(bench, (ST_ENTRY_RAMP,))
    for state in (ST_ENTRY_RAMP, ST_ENTRY_RESET, ST_SAFE):
        await bench.run_until(lambda got, s=state: got["seq_state"] == s,
                              limit=wait_limit(bench), what=STATE_NAMES[state])
        count = model.count
        got = await bench.step(dict(safe_req=1, fault_in=prm.fault_mask,
                                    kick=1, kick_key=STRAY_KEYS[2]))
        assert model.count == count, f"a request in {STATE_NAMES[state]} was counted"
    await back_to_run(bench)
    dut._log.info("safe request: %d cycles compared", bench.compared)


def entry_cases(prm):
    top = prm.time_max
    cases = [(0, 0, 0), (1, 1, 1), (1, 0, 2), (0, 2, 1), (2, 1, 0)]
    if (3 * top + 3) * prm.prescale <= 600:
        cases += [(top, top, top), (top, 0, 1), (0, top, 0)]
    return [tuple(min(value, top) for value in case) for case in cases]


@cocotb.test()
async def safe_entry_sequence(dut):
    """With HV on, a recoverable fault event in RUN in cycle c and no kick: warn rises in c+1 and
    falls with hv_en in e = c + 2 + Tw*P; readout_en and ctrl_rst_n fall in e + Tr*P + 1;
    ctrl_rst_n rises in SAFE, Ts*P + 1 cycles later (stays low in LATCHED); at the repeat limit
    ENTRY_RAMP starts in c+1 and warn never rises. Each edge is checked at its exact cycle."""
    bench = await new_bench(dut, SEED + 6, win_open_ticks=0, timeout_ticks=dut_time_max(dut))
    prm = bench.params
    model = bench.model
    P = prm.prescale
    for tw, tr, ts in entry_cases(prm):
        await fresh_run(bench)
        await bench.step(cmd("ground", prm.ground_key))   # ignored in RUN
        await fresh_run(bench)
        if model.repeat:
            await good_kick(bench)                  # a good kick clears the repeat count
        bench.config.update(warn_ticks=tw, ramp_ticks=tr, reset_ticks=ts)
        await bench.step(hv_cmd(prm))
        latch = prm.repeat_limit == 1
        bench.record = []
        await bench.step(dict(fault_in=1))         # cycle c
        assert bench.last["hv_en"] == 1
        entry = 1 if latch else 2 + tw * P
        reset_start = entry + tr * P + 1
        safe = reset_start + ts * P + 1
        await bench.run(safe + 3)
        trace = [got for _, _, got in bench.record]
        bench.record = None
        where = f"Tw={tw} Tr={tr} Ts={ts} P={P}"
        for cycle, got in enumerate(trace):
            at = f"{where} cycle c+{cycle}"
            expect(got, at, warn=int(not latch and 1 <= cycle < entry),
                   hv_en=int(cycle < entry), readout_en=int(cycle < reset_start),
                   ctrl_rst_n=int(cycle < reset_start or (cycle >= safe and not latch)))
        final = ST_LATCHED if latch else ST_SAFE
        assert trace[safe]["seq_state"] == final and trace[safe - 1]["seq_state"] == \
            ST_ENTRY_RESET, where
        # Commands with the wrong key or of the wrong kind do nothing; the right one leaves.
        await bench.step(cmd("exit", prm.ground_key))
        await bench.step(cmd("ground" if not latch else "exit", prm.exit_key if not latch else
                             prm.ground_key))
        assert model.state == final
    await back_to_run(bench)
    dut._log.info("safe entry: %d cases, %d cycles compared", len(entry_cases(prm)),
                  bench.compared)


@cocotb.test()
async def exit_command(dut):
    """SAFE is left only on cmd_exit with EXIT_KEY: the exit strobe with every other key and the
    other strobes with EXIT_KEY are ignored; the exit gives RUN (readout_en up, hv_en still low)
    in the next cycle; an exit command in every other state is ignored."""
    bench = await new_bench(dut, SEED + 7, win_open_ticks=0, timeout_ticks=dut_time_max(dut),
                            warn_ticks=0, ramp_ticks=0, reset_ticks=0)
    prm = bench.params
    model = bench.model
    for state in (ST_RUN, ST_WARN, ST_ENTRY_RAMP, ST_ENTRY_RESET, ST_LATCHED):
        if state == ST_WARN and prm.repeat_limit == 1:
            continue
        if state == ST_WARN:
            bench.config["warn_ticks"] = min(3, prm.time_max)
        await enter(bench, state)
        assert model.state == state
        await bench.step(exit_cmd(prm))
        assert not model.info.exit_accepted, f"exit accepted in {STATE_NAMES[state]}"
        assert model.state != ST_RUN or state == ST_RUN, f"exit left {STATE_NAMES[state]}"
        bench.config["warn_ticks"] = 0
        await back_to_run(bench)
    await enter(bench, ST_SAFE)
    refused = [cmd("exit", key) for key in prm.keys() + list(STRAY_KEYS) if key != prm.exit_key]
    refused += [cmd("hv_on", prm.exit_key), cmd("ground", prm.exit_key),
                dict(kick=1, kick_key=prm.exit_key), dict(cmd_key=prm.exit_key)]
    for pins in refused:
        got = await bench.step(pins)
        assert model.state == ST_SAFE, f"{pins} left SAFE"
    got = await bench.step(exit_cmd(prm))
    expect(got, "exit cycle", seq_state=ST_SAFE, readout_en=0)
    got = await bench.step()
    expect(got, "after the exit", seq_state=ST_RUN, readout_en=1, hv_en=0, ctrl_rst_n=1)
    dut._log.info("exit command: %d cycles compared", bench.compared)


@cocotb.test()
async def hv_command(dut):
    """cmd_hv_on with HV_KEY in RUN without a fault event: hv_en from the next cycle. Refused with
    another key, in the cycle of a fault event, in WARN and in every state after it. Kept from
    RUN to WARN and back; off at SAFE_ENTRY; off after the exit until a new command."""
    bench = await new_bench(dut, SEED + 8, win_open_ticks=0, timeout_ticks=dut_time_max(dut),
                            warn_ticks=min(3, dut_time_max(dut)), ramp_ticks=1, reset_ticks=0)
    prm = bench.params
    model = bench.model
    for key in [k for k in prm.keys() + list(STRAY_KEYS) if k != prm.hv_key]:
        got = await bench.step(cmd("hv_on", key))
        got = await bench.step()
        assert got["hv_en"] == 0, f"HV on with key {key:#06x}"
    await bench.step(cmd("exit", prm.hv_key))
    await bench.step(cmd("ground", prm.hv_key))
    assert (await bench.step())["hv_en"] == 0
    await bench.step(dict(hv_cmd(prm), fault_in=1))
    got = await bench.step()
    expect(got, "HV command with a fault event", hv_en=0)
    if model.state == ST_WARN:
        await bench.step(hv_cmd(prm))
        expect(await bench.step(), "HV command in WARN", hv_en=0, seq_state=ST_WARN)
    await back_to_run(bench)
    got = await bench.step(hv_cmd(prm))
    assert got["hv_en"] == 0
    got = await bench.step()
    expect(got, "HV command in RUN", hv_en=1)
    if prm.repeat_limit > 1:
        await bench.step(dict(fault_in=1))
        expect(await bench.step(), "WARN keeps HV", hv_en=1, seq_state=ST_WARN)
        await bench.step(kick(model.expected_key))
        expect(await bench.step(), "back in RUN", hv_en=1, seq_state=ST_RUN)
    await bench.step(dict(safe_req=1))
    await bench.run_until(lambda got: got["seq_state"] == ST_ENTRY_RAMP,
                          limit=wait_limit(bench), what="ENTRY_RAMP")
    assert bench.last["hv_en"] == 0
    for _ in range(prm.prescale + 2):
        await bench.step(hv_cmd(prm))
        assert bench.last["hv_en"] == 0
    await bench.run_until(lambda got: got["seq_state"] in (ST_SAFE, ST_LATCHED),
                          limit=wait_limit(bench), what="SAFE")
    await bench.step(hv_cmd(prm))
    await back_to_run(bench)
    for _ in range(3):
        got = await bench.step()
        expect(got, "after the exit", hv_en=0, seq_state=ST_RUN)
    await bench.step(hv_cmd(prm))
    expect(await bench.step(), "HV command after the exit", hv_en=1)
    dut._log.info("hv command: %d cycles compared", bench.compared)


@cocotb.test()
async def repeat_latch(dut):
    """REPEAT_LIMIT fault episodes without a good kick in between: the last goes from RUN
    straight to ENTRY_RAMP (warn never rises) and ends in LATCHED, the controller held in reset;
    exit and wrong ground commands are ignored; the ground command gives SAFE (ctrl_rst_n up,
    repeat count 0). A good kick between episodes clears the count: no latch."""
    bench = await new_bench(dut, SEED + 9, win_open_ticks=0, timeout_ticks=dut_time_max(dut),
                            warn_ticks=0, ramp_ticks=0, reset_ticks=1)
    prm = bench.params
    model = bench.model
    for episode in range(prm.repeat_limit):
        assert bench.last["repeat_count"] == episode
        await bench.step(dict(fault_in=1))
        got = await bench.step()
        last = episode + 1 == prm.repeat_limit
        expect(got, f"episode {episode + 1}", repeat_count=episode + 1, warn=int(not last),
               seq_state=ST_ENTRY_RAMP if last else ST_WARN)
        await bench.run_until(lambda got: got["seq_state"] in (ST_SAFE, ST_LATCHED),
                              limit=wait_limit(bench), what="SAFE or LATCHED")
        if not last:
            assert model.state == ST_SAFE
            await bench.step(exit_cmd(prm))
            await bench.step()
    assert model.state == ST_LATCHED
    for pins in [exit_cmd(prm), cmd("ground", prm.exit_key), cmd("ground", STRAY_KEYS[3]),
                 kick(prm.key_a), dict(fault_in=1, safe_req=1), hv_cmd(prm)] + [{}] * 10:
        got = await bench.step(pins)
        expect(got, f"LATCHED with {pins}", seq_state=ST_LATCHED, ctrl_rst_n=0, readout_en=0,
               hv_en=0, repeat_count=prm.repeat_limit)
    await bench.step(ground_cmd(prm))
    got = await bench.step()
    expect(got, "after ground", seq_state=ST_SAFE, ctrl_rst_n=1, repeat_count=0)
    await bench.step(exit_cmd(prm))
    await bench.step()
    # A good kick between episodes: never latched.
    if prm.repeat_limit > 1:
        for episode in range(prm.repeat_limit + 1):
            await bench.step(dict(fault_in=1))
            await bench.step(kick(model.expected_key))
            got = await bench.step()
            expect(got, f"kicked episode {episode}", seq_state=ST_RUN, repeat_count=0)
            await bench.step()
    dut._log.info("repeat latch: %d cycles compared", bench.compared)


@cocotb.test()
async def cause_registers(dut):
    """first_cause keeps the first cause since the last clear, last_cause follows every event,
    cause_seen collects; a clear in a cycle with an event records that event after the clear;
    good kicks, exits and ground commands clear nothing."""
    bench = await new_bench(dut, SEED + 10, win_open_ticks=int(dut_time_max(dut) > 1),
                            timeout_ticks=min(4, dut_time_max(dut)),
                            warn_ticks=min(5, dut_time_max(dut)), ramp_ticks=0, reset_ticks=0)
    prm = bench.params
    model = bench.model
    last_fault = prm.num_fault - 1
    await bench.step(dict(fault_in=1 << last_fault))
    await bench.step(kick(STRAY_KEYS[0]))
    await bench.step(dict(safe_req=1))
    got = await bench.step()
    seen = (1 << (SEEN_FAULT_BASE + last_fault)) | (1 << SEEN_KEY) | (1 << SEEN_SW_REQ)
    if model.state == ST_WARN or prm.repeat_limit > 1:
        expect(got, "three events", first_cause=CAUSE_FAULT_BASE + last_fault,
               last_cause=CAUSE_SW_REQ, cause_seen=seen, fault_count=min(3, prm.count_max))
    await back_to_run(bench)
    kept = {name: bench.last[name] for name in ("first_cause", "last_cause", "cause_seen",
                                                "fault_count")}
    assert kept["fault_count"] > 0
    await good_kick(bench)
    got = await bench.step()
    expect(got, "a good kick, exit and ground keep the causes", **kept)
    await bench.step(dict(cause_clr=1))
    got = await bench.step()
    expect(got, "clear", first_cause=0, last_cause=0, cause_seen=0, fault_count=0)
    # Timeout, then a clear together with an early kick in RUN after recovery.
    await bench.run_until(lambda got: got["seq_state"] != ST_RUN, limit=wait_limit(bench),
                          what="timeout")
    expect(bench.last, "timeout", first_cause=CAUSE_WD_TIMEOUT, fault_count=1)
    await fresh_run(bench)
    await bench.step(dict(kick(STRAY_KEYS[1]), cause_clr=1))
    got = await bench.step()
    expect(got, "clear with an event", first_cause=CAUSE_WD_KEY, last_cause=CAUSE_WD_KEY,
           cause_seen=1 << SEEN_KEY, fault_count=1)
    await back_to_run(bench)
    dut._log.info("cause registers: %d cycles compared", bench.compared)


@cocotb.test()
async def counter_saturation(dut):
    """The fault counter adds one per event and stops at 2**COUNT_W - 1 (a wide counter is
    loaded three below its end in every replica); a clear restarts it."""
    bench = await new_bench(dut, SEED + 11, win_open_ticks=0, timeout_ticks=dut_time_max(dut),
                            warn_ticks=dut_time_max(dut))
    prm = bench.params
    model = bench.model
    if prm.count_max > 40:
        bench.load_at(bench.cycle + 1, "u_cause.u_count_tmr", prm.count_max - 3)
        await bench.step()
    events = 0
    while bench.last["fault_count"] < prm.count_max or events < 4:
        if model.state not in (ST_RUN, ST_WARN):
            await back_to_run(bench)
        await bench.step(dict(fault_in=1))
        events += 1
        assert events < 200, "counter did not saturate"
    for _ in range(3):
        if model.state not in (ST_RUN, ST_WARN):
            await back_to_run(bench)
        await bench.step(dict(fault_in=1))
    got = await bench.step()
    expect(got, "saturated", fault_count=prm.count_max)
    await bench.step(dict(cause_clr=1))
    expect(await bench.step(), "cleared", fault_count=0)
    await back_to_run(bench)
    dut._log.info("counter saturation: %d cycles compared", bench.compared)


@cocotb.test()
async def times_at_zero_and_one(dut):
    """Every time input at 0 and 1 tick, for the default prescaler: timeout 0 faults in cycle 0
    of every RUN segment; a window of 0 takes a kick in cycle 0; W = T = 1 never opens; each
    timed state lasts T*P + 1 cycles."""
    bench = await new_bench(dut, SEED + 12, win_open_ticks=0, timeout_ticks=1, warn_ticks=0,
                            ramp_ticks=0, reset_ticks=0)
    prm = bench.params
    model = bench.model
    P = prm.prescale
    got, _ = await classify(bench, kick(prm.key_a))
    expect(got, "W = 0, kick at k = 0", seq_state=ST_RUN, fault_count=0)
    await idle_until_k(bench, P - 1)
    got, _ = await classify(bench, kick(prm.key_b))
    expect(got, "T = 1, kick at k = P-1", seq_state=ST_RUN, fault_count=0)
    bench.config["win_open_ticks"] = 1
    await idle_until_k(bench, P - 1)
    got, _ = await classify(bench, kick(prm.key_a))
    expect(got, "W = T = 1: early", last_cause=CAUSE_WD_EARLY)
    await back_to_run(bench)
    await until_state(bench, (ST_WARN, ST_ENTRY_RAMP), limit=P + 3)
    assert model.info.timeout and model.segment_cycle == 0 and model.info.state == ST_RUN
    # Timeout 0: the first cycle of a RUN segment faults.
    bench.config.update(timeout_ticks=0, warn_ticks=1)
    await back_to_run(bench)
    got, _ = await classify(bench, kick(model.expected_key))
    expect(got, "T = 0", last_cause=CAUSE_WD_TIMEOUT)
    # WARN of one tick lasts P + 1 cycles; the others 1.
    bench.record = []
    await bench.run_until(lambda got: got["seq_state"] in (ST_SAFE, ST_LATCHED),
                          limit=3 * P + 10, what="SAFE")
    states = [got["seq_state"] for _, _, got in bench.record]
    bench.record = None
    if prm.repeat_limit > 1 and states[0] == ST_WARN:
        assert states.count(ST_WARN) == P, f"WARN lasted {states.count(ST_WARN) + 1} cycles"
    assert states.count(ST_ENTRY_RAMP) == 1 and states.count(ST_ENTRY_RESET) == 1
    bench.config.update(timeout_ticks=1, warn_ticks=0)
    await back_to_run(bench)
    dut._log.info("times 0 and 1: %d cycles compared", bench.compared)


@cocotb.test()
async def times_at_maximum(dut):
    """Every time input at its maximum, 2**TIME_W - 1 ticks: the window opens at its last tick,
    the timeout fires at (2**TIME_W - 1) * P, warning, ramp-down and reset times each last
    (2**TIME_W - 1) * P + 1 cycles; W = T = maximum never opens."""
    top = dut_time_max(dut)
    bench = await new_bench(dut, SEED + 13, win_open_ticks=top - 1 if top > 1 else 0,
                            timeout_ticks=top, warn_ticks=top, ramp_ticks=top, reset_ticks=top)
    prm = bench.params
    model = bench.model
    P = prm.prescale
    timeout_k = top * P
    await idle_until_k(bench, timeout_k - 1)
    got, _ = await classify(bench, kick(prm.key_a))
    expect(got, "last window cycle at the maximum", seq_state=ST_RUN, fault_count=0)
    bench.config["win_open_ticks"] = top
    await idle_until_k(bench, timeout_k - 1)
    bench.record = []
    await bench.step(kick(prm.key_b))
    assert model.info.early, "W = T = maximum: the kick in the last cycle was not early"
    # The safe entry that follows, every time at its maximum.
    await until_state(bench, (ST_SAFE, ST_LATCHED), limit=4 * (timeout_k + 2))
    states = [got["seq_state"] for _, _, got in bench.record[1:]] + [model.state]
    bench.record = None
    for state in (ST_WARN, ST_ENTRY_RAMP, ST_ENTRY_RESET):
        if state == ST_WARN and prm.repeat_limit == 1:
            continue
        length = states.count(state)
        assert length == timeout_k + 1, f"{STATE_NAMES[state]} lasted {length} cycles"
    # The timeout at the maximum, the other times at 0.
    bench.config.update(warn_ticks=0, ramp_ticks=0, reset_ticks=0)
    await back_to_run(bench)
    assert model.segment_cycle == 0
    bench.record = []
    await until_state(bench, (ST_WARN, ST_ENTRY_RAMP), limit=timeout_k + 3)
    assert model.info.timeout and len(bench.record) == timeout_k + 1, \
        f"timeout after {len(bench.record)} cycles, expected in cycle {timeout_k}"
    bench.record = None
    await back_to_run(bench)
    dut._log.info("times at maximum (%d ticks): %d cycles compared", top, bench.compared)


@cocotb.test()
async def time_inputs_change(dut):
    """Time inputs are used as they are in each cycle: lowering one below the count in progress
    expires it in that cycle, raising one extends the state."""
    top = dut_time_max(dut)
    bench = await new_bench(dut, SEED + 14, win_open_ticks=0, timeout_ticks=top,
                            warn_ticks=top, ramp_ticks=top, reset_ticks=top)
    prm = bench.params
    model = bench.model
    P = prm.prescale
    await bench.step(dict(fault_in=1))
    for state in (ST_WARN, ST_ENTRY_RAMP, ST_ENTRY_RESET):
        if model.state != state:
            continue
        await bench.run(2 * P + 1)
        name = {ST_WARN: "warn_ticks", ST_ENTRY_RAMP: "ramp_ticks",
                ST_ENTRY_RESET: "reset_ticks"}[state]
        bench.config[name] = 1
        await bench.step()                          # expired in this cycle
        got = await bench.step()
        assert got["seq_state"] != state, f"{STATE_NAMES[state]} did not end when lowered"
    await bench.run_until(lambda got: got["seq_state"] in (ST_SAFE, ST_LATCHED),
                          limit=wait_limit(bench), what="SAFE")
    bench.config.update(warn_ticks=0, ramp_ticks=0, reset_ticks=0, timeout_ticks=top)
    await back_to_run(bench)
    await bench.run(2 * P + 1)
    bench.config["timeout_ticks"] = 1
    got, _ = await classify(bench, {})
    expect(got, "timeout lowered below the count", last_cause=CAUSE_WD_TIMEOUT)
    bench.config["timeout_ticks"] = top
    await back_to_run(bench)
    dut._log.info("time inputs change: %d cycles compared", bench.compared)


@cocotb.test()
async def kick_with_fault(dut):
    """A good kick in the cycle of a fault event: in RUN the event wins (WARN, or ENTRY_RAMP at the
    limit) but the key changes and the count starts again at 1; in WARN the state stays WARN and
    the count goes to 0. Kicks and faults in SAFE_ENTRY, SAFE and LATCHED are ignored."""
    bench = await new_bench(dut, SEED + 15, win_open_ticks=0, timeout_ticks=dut_time_max(dut),
                            warn_ticks=min(4, dut_time_max(dut)), ramp_ticks=1, reset_ticks=1)
    prm = bench.params
    model = bench.model
    for _ in range(2):
        key_before = model.key_sel
        await bench.step(dict(kick(model.expected_key), fault_in=1))
        got = await bench.step()
        expect(got, "good kick with a fault in RUN", repeat_count=1,
               seq_state=ST_WARN if prm.repeat_limit > 1 else ST_ENTRY_RAMP)
        assert model.key_sel != key_before
        if model.state == ST_WARN:
            await bench.step(dict(kick(model.expected_key), fault_in=1))
            got = await bench.step()
            expect(got, "good kick with a fault in WARN", repeat_count=0, seq_state=ST_WARN)
        await back_to_run(bench)
    await bench.step(dict(safe_req=1))
    for state in (ST_ENTRY_RAMP, ST_ENTRY_RESET, ST_SAFE):
        await bench.run_until(lambda got, s=state: got["seq_state"] == s,
                              limit=wait_limit(bench), what=STATE_NAMES[state])
        count = model.count
        await bench.step(dict(kick(prm.key_a), fault_in=prm.fault_mask))
        await bench.step(kick(STRAY_KEYS[0]))
        assert model.count == count
    await back_to_run(bench)
    dut._log.info("kick with fault: %d cycles compared", bench.compared)


@cocotb.test()
async def custom_keys(dut):
    """With keys of the build's own, the default keys are stray keys: no good kick, no exit, no
    HV, no ground."""
    bench = await new_bench(dut, SEED + 16, win_open_ticks=0, timeout_ticks=dut_time_max(dut),
                            warn_ticks=0, ramp_ticks=0, reset_ticks=0)
    prm = bench.params
    model = bench.model
    defaults = [0x5AA5, 0xA55A, 0x3C96, 0x96C3, 0xC33C]
    assert not set(defaults) & set(prm.keys()), "the build uses a default key"
    got, _ = await classify(bench, kick(defaults[0]))
    expect(got, "default KEY_A", last_cause=CAUSE_WD_KEY)
    await bench.step(cmd("hv_on", defaults[3]))
    await back_to_run(bench)
    await bench.step(cmd("hv_on", defaults[3]))
    assert (await bench.step())["hv_en"] == 0
    await enter(bench, ST_SAFE, hv=False)
    await bench.step(cmd("exit", defaults[2]))
    assert (await bench.step())["seq_state"] == ST_SAFE
    await back_to_run(bench)
    dut._log.info("custom keys: %d cycles compared", bench.compared)
