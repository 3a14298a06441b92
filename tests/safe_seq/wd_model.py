"""Cycle-accurate model of safe_seq, written from its specification: the time base, the watchdog
window, the fault causes and their priority, the sequencer with its repeat count, high-voltage
and non-recoverable flags, the cause registers and reset. Every output in every cycle.
"""

from dataclasses import dataclass

KEY_W = 16
KEY_MASK = (1 << KEY_W) - 1
CAUSE_W = 5
STATE_W = 3

# Sequencer states (specification, "Sequencer").
ST_RUN = 0
ST_WARN = 1
ST_ENTRY_RAMP = 2
ST_ENTRY_RESET = 3
ST_SAFE = 4
ST_LATCHED = 5
ILLEGAL_STATES = (6, 7)
STATE_NAMES = {ST_RUN: "RUN", ST_WARN: "WARN", ST_ENTRY_RAMP: "ENTRY_RAMP",
               ST_ENTRY_RESET: "ENTRY_RESET", ST_SAFE: "SAFE", ST_LATCHED: "LATCHED",
               6: "ILLEGAL6", 7: "ILLEGAL7"}
WATCHED_STATES = (ST_RUN, ST_WARN)

# Cause codes and cause_seen bit positions (specification, "Fault inputs and causes").
CAUSE_NONE = 0
CAUSE_WD_EARLY = 1
CAUSE_WD_TIMEOUT = 2
CAUSE_WD_KEY = 3
CAUSE_SW_REQ = 4
CAUSE_SEQ_ILLEGAL = 5
CAUSE_FAULT_BASE = 16
SEEN_EARLY = 0
SEEN_TIMEOUT = 1
SEEN_KEY = 2
SEEN_SW_REQ = 3
SEEN_ILLEGAL = 4
SEEN_FAULT_BASE = 5
NUM_CAUSE_FIXED = 5

# The output register {hv_en, readout_en, ctrl_rst_n, warn} (specification, "Sequencer" and
# "Reset"): hv_en in bit 3; its reset value is RUN's with the high voltage off but ctrl_rst_n
# low, so that the controller stays in reset through reset and cycle 0 and leaves it at the edge
# ending cycle 0, which loads RUN's row.
OUT_HV, OUT_READOUT, OUT_CTRL_RST_N, OUT_WARN = 3, 2, 1, 0
OUT_W = 4


def decode(state, hv_on):
    """The output register's value for a state (never illegal as a next state) and flag."""
    hv_en = hv_on if state in WATCHED_STATES else 0
    readout_en = int(state in (ST_RUN, ST_WARN, ST_ENTRY_RAMP))
    ctrl_rst_n = int(state not in (ST_ENTRY_RESET, ST_LATCHED))
    warn = int(state == ST_WARN)
    return (hv_en << OUT_HV) | (readout_en << OUT_READOUT) | (ctrl_rst_n << OUT_CTRL_RST_N) | \
        (warn << OUT_WARN)


OUT_RESET = decode(ST_RUN, 0) & ~(1 << OUT_CTRL_RST_N)

DEFAULT_KEYS = dict(key_a=0x5AA5, key_b=0xA55A, exit_key=0x3C96, hv_key=0x96C3,
                    ground_key=0xC33C)

INPUT_NAMES = ("rst_n", "kick", "kick_key", "win_open_ticks", "timeout_ticks", "fault_in",
               "fault_en", "fault_fatal", "safe_req", "warn_ticks", "ramp_ticks", "reset_ticks",
               "cmd_key", "cmd_exit", "cmd_hv_on", "cmd_ground", "cause_clr")
OUTPUT_NAMES = ("hv_en", "readout_en", "ctrl_rst_n", "warn", "seq_state", "repeat_count",
                "first_cause", "last_cause", "cause_seen", "fault_count")
# Outputs an upset of one replica may change: none (the block has no disagreement output).
UPSET_FLAG_OUTPUTS = ()


def clog2(value):
    return max(0, (value - 1).bit_length())


@dataclass
class Params:
    prescale: int = 50000
    time_w: int = 16
    num_fault: int = 8
    repeat_limit: int = 3
    count_w: int = 8
    tmr_ctrl: int = 1
    key_a: int = DEFAULT_KEYS["key_a"]
    key_b: int = DEFAULT_KEYS["key_b"]
    exit_key: int = DEFAULT_KEYS["exit_key"]
    hv_key: int = DEFAULT_KEYS["hv_key"]
    ground_key: int = DEFAULT_KEYS["ground_key"]

    HDL_NAMES = dict(prescale="PRESCALE", time_w="TIME_W", num_fault="NUM_FAULT",
                     repeat_limit="REPEAT_LIMIT", count_w="COUNT_W", tmr_ctrl="TMR_CTRL",
                     key_a="KEY_A", key_b="KEY_B", exit_key="EXIT_KEY", hv_key="HV_KEY",
                     ground_key="GROUND_KEY")

    @classmethod
    def from_dict(cls, values):
        """From the HDL parameter names (as passed to the build); keys as integers or as
        Verilog literals such as "16'h3C96"."""
        kwargs = {}
        for attr, name in cls.HDL_NAMES.items():
            if name in values:
                value = values[name]
                if isinstance(value, str):
                    value = int(value.split("'h")[-1].replace("_", ""), 16)
                kwargs[attr] = int(value)
        return cls(**kwargs)

    def hdl(self):
        """The parameters under their HDL names (keys as Verilog literals)."""
        out = {}
        for attr, name in self.HDL_NAMES.items():
            value = getattr(self, attr)
            out[name] = f"16'h{value:04X}" if attr.endswith("key") or attr.startswith("key") \
                else value
        return out

    @property
    def num_rep(self):
        return 3 if self.tmr_ctrl else 1

    @property
    def presc_w(self):
        return max(1, clog2(self.prescale))

    @property
    def repeat_w(self):
        return clog2(self.repeat_limit + 1)

    @property
    def num_cause(self):
        return self.num_fault + NUM_CAUSE_FIXED

    @property
    def count_max(self):
        return (1 << self.count_w) - 1

    @property
    def time_max(self):
        return (1 << self.time_w) - 1

    @property
    def fault_mask(self):
        return (1 << self.num_fault) - 1

    def keys(self):
        return [self.key_a, self.key_b, self.exit_key, self.hv_key, self.ground_key]

    def registers(self):
        """Every TMR register: (instance path from the top, bits per replica), as the
        specification's TMR table lists them. The prescaler has no flop with PRESCALE = 1."""
        regs = []
        if self.prescale > 1:
            regs.append(("u_prescaler.gen_count.u_presc_tmr", self.presc_w))
        regs += [("u_window.u_ticks_tmr", self.time_w), ("u_window.u_key_tmr", 1),
                 ("u_seq.u_state_tmr", STATE_W), ("u_seq.u_step_tmr", self.time_w),
                 ("u_seq.u_repeat_tmr", self.repeat_w), ("u_seq.u_hv_tmr", 1),
                 ("u_seq.u_fatal_tmr", 1), ("u_seq.u_out_tmr", OUT_W),
                 ("u_cause.u_first_tmr", CAUSE_W),
                 ("u_cause.u_last_tmr", CAUSE_W), ("u_cause.u_seen_tmr", self.num_cause),
                 ("u_cause.u_count_tmr", self.count_w)]
        return regs


def default_config(prm):
    """Static inputs of a bench unless a test sets them: every fault input watched and
    recoverable, short times."""
    short = min(2, prm.time_max)
    return dict(win_open_ticks=int(prm.time_max > 1), timeout_ticks=min(4, prm.time_max),
                fault_en=prm.fault_mask,
                fault_fatal=0, warn_ticks=short, ramp_ticks=short, reset_ticks=short)


def idle_strobes(prm):
    del prm
    return dict(kick=0, kick_key=0, fault_in=0, safe_req=0, cmd_key=0, cmd_exit=0, cmd_hv_on=0,
                cmd_ground=0, cause_clr=0)


@dataclass
class Inputs:
    """Pin values of one cycle, as the bench drove them."""
    rst_n: int = 1
    kick: int = 0
    kick_key: int = 0
    win_open_ticks: int = 0
    timeout_ticks: int = 0
    fault_in: int = 0
    fault_en: int = 0
    fault_fatal: int = 0
    safe_req: int = 0
    warn_ticks: int = 0
    ramp_ticks: int = 0
    reset_ticks: int = 0
    cmd_key: int = 0
    cmd_exit: int = 0
    cmd_hv_on: int = 0
    cmd_ground: int = 0
    cause_clr: int = 0


@dataclass
class Cycle:
    """What the model decided in one cycle, for tests that check a rule directly."""
    state: int = ST_RUN
    next_state: int = ST_RUN
    tick: int = 0
    early: int = 0
    timeout: int = 0
    wrong_key: int = 0
    good: int = 0
    event: int = 0
    fatal_event: int = 0
    code: int = CAUSE_NONE
    cause_set: int = 0
    restart: int = 0
    hv_accepted: int = 0
    exit_accepted: int = 0
    ground_accepted: int = 0


# The model's registers, under the instance path of the design's ns_tmr_reg that holds each.
REGISTER_ATTRS = {"u_prescaler.gen_count.u_presc_tmr": "presc", "u_window.u_ticks_tmr": "win_ticks",
                  "u_window.u_key_tmr": "key_sel", "u_seq.u_state_tmr": "state",
                  "u_seq.u_step_tmr": "step_ticks", "u_seq.u_repeat_tmr": "repeat",
                  "u_seq.u_hv_tmr": "hv_on", "u_seq.u_fatal_tmr": "fatal",
                  "u_seq.u_out_tmr": "out",
                  "u_cause.u_first_tmr": "first", "u_cause.u_last_tmr": "last",
                  "u_cause.u_seen_tmr": "seen", "u_cause.u_count_tmr": "count"}


class SafeSeqModel:
    """One call of cycle() per clock cycle: the inputs of that cycle in, the outputs of that
    cycle out, then the state that the rising edge at its end leaves.

    The registers hold the voted values. A single-replica upset is outvoted and healed at the
    next edge, so with TMR it changes nothing here; without TMR it is the register's new value.
    """

    def __init__(self, params):
        self.params = params
        self.info = Cycle()
        self.reset()

    # ------------------------------------------------------------------ state
    def reset(self):
        self.presc = 0
        self.win_ticks = 0
        self.key_sel = 0
        self.state = ST_RUN
        self.step_ticks = 0
        self.repeat = 0
        self.hv_on = 0
        self.fatal = 0
        self.out = OUT_RESET
        self.first = CAUSE_NONE
        self.last = CAUSE_NONE
        self.seen = 0
        self.count = 0
        self.segment_cycle = 0          # cycles since the segment started (for messages)

    @property
    def expected_key(self):
        return self.params.key_b if self.key_sel else self.params.key_a

    def describe(self):
        return (f"{STATE_NAMES[self.state]} k={self.segment_cycle} presc={self.presc} "
                f"win={self.win_ticks} step={self.step_ticks} key={'AB'[self.key_sel]} "
                f"rep={self.repeat} hv={self.hv_on} fatal={self.fatal}")

    def outputs(self):
        """The four control outputs come from the output register, the rest from the voted
        registers themselves."""
        out = self.out
        return dict(hv_en=out >> OUT_HV & 1, readout_en=out >> OUT_READOUT & 1,
                    ctrl_rst_n=out >> OUT_CTRL_RST_N & 1, warn=out >> OUT_WARN & 1,
                    seq_state=self.state, repeat_count=self.repeat,
                    first_cause=self.first, last_cause=self.last, cause_seen=self.seen,
                    fault_count=self.count)

    # ------------------------------------------------------------------ upsets
    def flip(self, path, replica, bit):
        """One replica bit flipped for the current cycle: outvoted with TMR; without TMR the
        single copy is the register."""
        del replica
        if self.params.tmr_ctrl:
            return
        attr = REGISTER_ATTRS[path]
        setattr(self, attr, getattr(self, attr) ^ (1 << bit))

    def load(self, path, value):
        """Every replica of a register written with value in the current cycle."""
        setattr(self, REGISTER_ATTRS[path], value)

    # ------------------------------------------------------------------ one cycle
    def tick(self):
        return int(self.params.prescale == 1 or self.presc == self.params.prescale - 1)

    def watchdog(self, inp):
        """(early, timeout, wrong_key, good) of this cycle."""
        early = timeout = wrong = good = 0
        key_ok = (inp.kick_key & KEY_MASK) == self.expected_key
        if self.state == ST_RUN:
            if self.win_ticks >= inp.timeout_ticks:
                timeout = 1                     # a kick in this cycle is ignored
            elif inp.kick:
                if not key_ok:
                    wrong = 1
                elif self.win_ticks < inp.win_open_ticks:
                    early = 1
                else:
                    good = 1
        elif self.state == ST_WARN and inp.kick:
            if key_ok:
                good = 1
            else:
                wrong = 1
        return early, timeout, wrong, good

    def causes(self, inp, early, timeout, wrong):
        """(cause_seen bits, highest-priority code, non-recoverable) of this cycle."""
        prm = self.params
        watched = self.state in WATCHED_STATES
        faults = (inp.fault_in & inp.fault_en & prm.fault_mask) if watched else 0
        sw_req = inp.safe_req if watched else 0
        illegal = int(self.state in ILLEGAL_STATES)
        bits = (early << SEEN_EARLY) | (timeout << SEEN_TIMEOUT) | (wrong << SEEN_KEY) | \
            (sw_req << SEEN_SW_REQ) | (illegal << SEEN_ILLEGAL) | (faults << SEEN_FAULT_BASE)
        code = CAUSE_NONE
        if faults:
            lowest = (faults & -faults).bit_length() - 1
            code = CAUSE_FAULT_BASE + lowest
        elif timeout:
            code = CAUSE_WD_TIMEOUT
        elif wrong:
            code = CAUSE_WD_KEY
        elif early:
            code = CAUSE_WD_EARLY
        elif sw_req:
            code = CAUSE_SW_REQ
        elif illegal:
            code = CAUSE_SEQ_ILLEGAL
        fatal = int(bool(faults & inp.fault_fatal) or bool(sw_req))
        return bits, code, fatal

    def cycle(self, inp, reset_after_sample=False):
        """Outputs of this cycle; then the edge at its end. reset_after_sample: rst_n falls
        after the outputs were sampled and before that edge."""
        prm = self.params
        if not inp.rst_n:
            self.reset()
            self.info = Cycle()
            return self.outputs()
        out = self.outputs()
        if reset_after_sample:
            self.reset()
            self.info = Cycle()
            return out

        info = Cycle(state=self.state, tick=self.tick())
        early, timeout, wrong, good = self.watchdog(inp)
        bits, code, fatal_event = self.causes(inp, early, timeout, wrong)
        event = int(bits != 0)
        info.early, info.timeout, info.wrong_key, info.good = early, timeout, wrong, good
        info.event, info.fatal_event, info.code, info.cause_set = event, fatal_event, code, bits

        state, repeat = self.state, self.repeat
        next_state, next_repeat, next_fatal = state, repeat, 0
        if state == ST_RUN:
            if event:
                next_repeat = min((0 if good else repeat) + 1, prm.repeat_limit)
                next_state = ST_ENTRY_RAMP if next_repeat == prm.repeat_limit else ST_WARN
                next_fatal = fatal_event
            elif good:
                next_repeat = 0
        elif state == ST_WARN:
            if good:
                next_repeat = 0
            if good and not self.fatal and not event:
                next_state = ST_RUN
            elif self.step_ticks >= inp.warn_ticks:
                next_state = ST_ENTRY_RAMP
            next_fatal = self.fatal | fatal_event
        elif state == ST_ENTRY_RAMP:
            if self.step_ticks >= inp.ramp_ticks:
                next_state = ST_ENTRY_RESET
        elif state == ST_ENTRY_RESET:
            if self.step_ticks >= inp.reset_ticks:
                next_state = ST_LATCHED if repeat >= prm.repeat_limit else ST_SAFE
        elif state == ST_SAFE:
            if inp.cmd_exit and (inp.cmd_key & KEY_MASK) == prm.exit_key:
                next_state = ST_RUN
                info.exit_accepted = 1
        elif state == ST_LATCHED:
            if inp.cmd_ground and (inp.cmd_key & KEY_MASK) == prm.ground_key:
                next_state = ST_SAFE
                next_repeat = 0
                info.ground_accepted = 1
        else:
            next_state = ST_ENTRY_RAMP
        if next_state != ST_WARN:
            next_fatal = 0

        hv_on = self.hv_on
        if state == ST_RUN and not event and inp.cmd_hv_on and \
                (inp.cmd_key & KEY_MASK) == prm.hv_key:
            hv_on = 1
            info.hv_accepted = 1
        if next_state not in WATCHED_STATES:
            hv_on = 0

        restart = int(next_state != state or (state == ST_RUN and good))
        tick = info.tick
        if restart:
            presc, win_ticks, step_ticks = 0, 0, 0
            self.segment_cycle = 0
        else:
            presc = 0 if prm.prescale == 1 else (self.presc + 1) % prm.prescale
            win_ticks = min(self.win_ticks + tick, prm.time_max)
            step_ticks = min(self.step_ticks + tick, prm.time_max)
            self.segment_cycle += 1
        key_sel = (self.key_sel ^ good) if state in WATCHED_STATES else 0

        first, last, seen, count = self.first, self.last, self.seen, self.count
        if inp.cause_clr:
            first, last, seen, count = CAUSE_NONE, CAUSE_NONE, 0, 0
        if event:
            if first == CAUSE_NONE:
                first = code
            last = code
            seen |= bits
            count = min(count + 1, prm.count_max)

        info.next_state, info.restart = next_state, restart
        self.presc, self.win_ticks, self.step_ticks, self.key_sel = presc, win_ticks, \
            step_ticks, key_sel
        self.state, self.repeat, self.fatal, self.hv_on = next_state, next_repeat, next_fatal, \
            hv_on
        self.out = decode(next_state, hv_on)
        self.first, self.last, self.seen, self.count = first, last, seen, count
        self.info = info
        return out
