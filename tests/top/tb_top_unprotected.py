"""Single-event upsets in nibble_scrub's unprotected report registers and counters, under random
traffic with memory errors and counter clears; built without the checkers, whose report and
counter rules such an upset breaks on purpose.

Beside the model that takes each upset, a second model runs without it: the design must differ
from that one only in the upset register, by the specification's stated effect ("Triple modular
redundancy", the table of unprotected registers)."""

import copy

import cocotb

from top.tb_top_bench import QUALIFIED, Bench

REPORT = "u_err_report"
# Register (model name): (flop vector in the design, first bit, width) for the given COUNT_W,
# CHECK_W, CORR_BIT_W and ADDR_W.
PULSES = ("corr_pulse", "uncorr_pulse", "sweep_done", "tmr_err", "wb_drop", "init_done")
HELD = {"corr_addr": ("corr_pulse",), "corr_bit": ("corr_pulse",),
        "uncorr_addr": ("uncorr_pulse",), "uncorr_syndrome": ("uncorr_pulse",),
        "err_from_scrub": ("corr_pulse", "uncorr_pulse")}
COUNTERS = {"corr_count": ("corr_pulse", 0), "uncorr_count": ("uncorr_pulse", 1),
            "upset_count": ("tmr_err", 2)}


def flop_map(bench):
    """{register: (design path, first bit, width)} of every unprotected register under test."""
    count_w = bench.params["COUNT_W"]
    corr_bit_w = (bench.code_w - 1).bit_length()
    widths = {"corr_pulse": 1, "uncorr_pulse": 1, "sweep_done": 1, "tmr_err": 1, "wb_drop": 1,
              "init_done": 1, "corr_addr": bench.addr_w, "uncorr_addr": bench.addr_w,
              "corr_bit": corr_bit_w, "uncorr_syndrome": bench.code_w - bench.data_w,
              "err_from_scrub": 1}
    flops = {name: (f"{REPORT}.{name}", 0, width) for name, width in widths.items()}
    flops["init_done_delay"] = (f"{REPORT}.init_last_m", 0, 1)
    for name, (_, index) in COUNTERS.items():
        flops[name] = (f"{REPORT}.count_q", index * count_w, count_w)
    return flops


class Shadowed:
    """The bench's model, with a second model beside it that gets the same inputs but not the
    last upset: a copy of the first taken just before it, so each upset is judged alone."""

    def __init__(self, model):
        self.model = model
        self.shadow = copy.deepcopy(model)
        self.shadow_out = None

    def resync(self):
        self.shadow = copy.deepcopy(self.model)

    def cycle(self, **inputs):
        self.shadow_out = self.shadow.cycle(**inputs)
        return self.model.cycle(**inputs)

    def __getattr__(self, name):
        return getattr(self.model, name)


class UpsetBench(Bench):
    """The shared bench; logs the design's outputs beside the upset-free model's, per cycle."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.model = Shadowed(self.model)
        self.keep_log = False
        self.rows = []                  # (bench cycle, spec cycle, design, upset-free, count_clr)
        self.planned = []               # (bench cycle from, register, bit, wanted bit value)
        self.applied = []               # (bench cycle, register, bit, value before)
        self.given_up = []
        self.flops = flop_map(self)
        self.spacing = 60               # cycles at least between two upsets
        self.patience = 400             # cycles a planned upset waits for its wanted value

    def compare(self, got, expected, spec):
        super().compare(got, expected, spec)
        if spec is not None:
            self.rows.append((self.bench_cycle, spec, got, self.model.shadow_out,
                              self.count_clr))

    def plan(self, bench_cycle, register, bit, wanted=None):
        """An upset of register's bit in the first cycle from bench_cycle on in which the bit
        holds wanted (0: a bit set by the upset; 1: one cleared; None: either), at least
        spacing cycles after the upset before it; given up after patience cycles."""
        self.planned.append((bench_cycle, register, bit, wanted))

    def register_value(self, register):
        """The model's value of register during the coming cycle."""
        if register == "init_done_delay":
            return int(self.model.model.init_last_q)
        return self.model.model.out[register]

    async def one_cycle(self):
        coming = self.bench_cycle + 1
        last = self.applied[-1][0] if self.applied else None
        free = self.spec_cycle is not None and (last is None or coming >= last + self.spacing)
        for plan in list(self.planned):
            start, register, bit, wanted = plan
            if coming > start + self.patience:
                self.planned.remove(plan)
                self.given_up.append(plan)
                continue
            if not free or start > coming:
                continue
            value = (self.register_value(register) >> bit) & 1
            if wanted is not None and value != wanted:
                continue
            path, offset, _ = self.flops[register]
            self.model.resync()
            self.flop_upset_at(coming, path, offset + bit, register, bit)
            self.applied.append((coming, register, bit, value))
            self.planned.remove(plan)
            free = False
            if register in COUNTERS and value == 0:
                # count_clr within the window of every counter upset that sets a bit: the
                # offset, or the saturation of a one-bit counter, ends there.
                self.at(coming + 30, lambda hooked: setattr(hooked, "count_clr", 1))
                self.at(coming + 31, lambda hooked: setattr(hooked, "count_clr", 0))
        await super().one_cycle()


def unequal(got, clean):
    """Outputs in which the design differs from the upset-free model, where they are compared."""
    return {name for name, value in clean.items()
            if got[name] != value and not (name in QUALIFIED and not clean[QUALIFIED[name]])}


def check_effect(bench, upset, count_max):
    """The design against the upset-free model from the upset on, until the next upset: only
    the upset register differs, by its stated effect. Returns how long it differed."""
    when, register, bit, before = upset
    later = [cyc for cyc, _, _, _ in bench.applied if cyc > when]
    until = later[0] if later else None
    rows = [row for row in bench.rows if row[0] >= when and (until is None or row[0] < until)]
    assert rows and rows[0][0] == when, f"upset in bench cycle {when}: no cycle logged"
    name = "init_done" if register == "init_done_delay" else register
    label = f"upset of {register} bit {bit} ({before} to {1 - before}) in bench cycle {when}"
    differing = 0
    cleared = False
    for index, (cyc, spec, got, clean, count_clr) in enumerate(rows):
        others = unequal(got, clean) - {name}
        assert not others, f"{label}: in bench cycle {cyc} also {sorted(others)} differ: " \
            f"{ {key: (got[key], clean[key]) for key in others} }"
        if got[name] != clean[name]:
            differing += 1
        if register in PULSES:
            # One wrong, missed or spurious pulse in the upset cycle only.
            assert (got[name] != clean[name]) == (cyc == when), \
                f"{label}: {name} {got[name]} against {clean[name]} in bench cycle {cyc}"
        elif register == "init_done_delay":
            assert (got[name] != clean[name]) == (cyc == when + 1), \
                f"{label}: init_done {got[name]} against {clean[name]} in bench cycle {cyc}"
        elif register in HELD:
            # Wrong until the next report of its kind, which loads the right value again.
            if index and any(got[pulse] for pulse in HELD[register]):
                cleared = True
            assert (got[name] != clean[name]) == (not cleared), \
                f"{label}: {name} {got[name]:#x} against {clean[name]:#x} in bench cycle {cyc}"
            if not cleared:
                assert got[name] ^ clean[name] == 1 << bit, f"{label}: not one bit off"
        else:
            # A counter: off by the bit's weight, counting on from there, until count_clr.
            pulse = COUNTERS[register][0]
            if index == 0:
                assert got[name] == clean[name] ^ (1 << bit), f"{label}: counter {got[name]}"
                previous = got[name]
                previous_clr = count_clr
                continue
            if cleared or previous_clr:
                cleared = True
                assert got[name] == clean[name], \
                    f"{label}: {name} {got[name]} after count_clr, {clean[name]} expected"
            else:
                step = previous + got[pulse] if previous != count_max else previous
                assert got[name] == step, \
                    f"{label}: {name} {got[name]} in bench cycle {cyc}, counting on from " \
                    f"{previous} gives {step}"
                if got[name] != count_max and clean[name] != count_max:
                    assert abs(got[name] - clean[name]) == 1 << bit, \
                        f"{label}: {name} {got[name]} against {clean[name]}"
            previous = got[name]
            previous_clr = count_clr
    return differing, cleared


@cocotb.test()
async def test_unprotected_upsets(dut):
    """Every bit of every counter, report register, pulse register, tmr_err, init_done and its
    delay register takes an upset, each 0 to 1 and 1 to 0 where the traffic lets it be 1,
    under client traffic on a small pool of words with memory errors, replica upsets and
    random count_clr: the design differs from the upset-free model only in that register, by
    the specification's effect; every output matches the model that takes the upsets."""
    bench = UpsetBench(dut, seed=501)
    await bench.start()
    code_w = bench.code_w
    count_max = 2 ** bench.params["COUNT_W"] - 1
    rng = bench.rng
    pool = list(range(40, 72))
    pick = lambda rng: rng.choice(pool)  # noqa: E731
    bench.wr.random_traffic(pick, gap_max=3)
    bench.rd.random_traffic(pick, gap_max=1)
    start = bench.bench_cycle + 1
    # One upset planned every 80 cycles, applied at least 60 after the one before it.
    interval = 80
    upsets = []
    for register, (_, _, width) in bench.flops.items():
        bits = list(range(width))
        if width > 6:
            bits = sorted({0, width - 1} | set(rng.sample(range(width), 4)))
        for bit in bits:
            for wanted in (0, 1):
                upsets.append((register, bit, wanted))
    rng.shuffle(upsets)
    cycles = interval * (len(upsets) + 2)
    for index, (register, bit, wanted) in enumerate(upsets):
        bench.plan(start + interval * (index + 1), register, bit, wanted)
    for offset in range(3, cycles, 5):
        bench.sram.flip_at(start + offset, rng.choice(pool),
                           rng.sample(range(code_w), rng.choice((1, 1, 2))))

    def flip_ahead(hooked, bits):
        # A word the sweep reads in two frames (the model's pointer, which the design's sweep
        # follows), for scrub reports.
        hooked.sram.flip_now((hooked.model.ptr + 2) % bench.depth, bits)

    for offset in range(30, cycles, 50):
        bits = rng.sample(range(code_w), rng.choice((1, 2)))
        bench.at(start + offset, lambda hooked, bits=bits: flip_ahead(hooked, bits))
    if bench.tmr:
        # Protected upsets beside them, in the memory command and address registers.
        for offset in range(17, cycles, 41):
            path = rng.choice(("u_mem_port.u_cmd_tmr", "u_mem_port.u_addr_tmr")) + ".replica_q"
            bench.upset_at(start + offset, path, rng.randrange(3),
                           rng.randrange(len(bench.handle(path)) // 3))
    for offset in sorted(rng.sample(range(interval, cycles), cycles // 400)):
        bench.at(start + offset, lambda hooked: setattr(hooked, "count_clr", 1))
        bench.at(start + offset + 1, lambda hooked: setattr(hooked, "count_clr", 0))
    await bench.run(cycles)
    await bench.drain()
    kinds = {}
    for upset in bench.applied:
        differing, cleared = check_effect(bench, upset, count_max)
        register = upset[1]
        entry = kinds.setdefault(register, [0, 0, 0])
        entry[upset[3]] += 1
        entry[2] += int(cleared)
    for register, (set_bits, cleared_bits, ended) in sorted(kinds.items()):
        dut._log.info("%s: %d upsets 0 to 1, %d upsets 1 to 0, %d effects ended by a report "
                      "or count_clr", register, set_bits, cleared_bits, ended)
    missing = {register for register in bench.flops if register not in kinds}
    assert not missing, f"no upset applied to {sorted(missing)}"
    assert all(kinds[register][0] for register in bench.flops), "a register missed 0 to 1"
    # 1 to 0 needs the register at 1: reached for every register traffic sets within the run.
    for register in list(HELD) + list(COUNTERS) + ["corr_pulse", "uncorr_pulse", "tmr_err"]:
        if register == "upset_count" or register == "tmr_err":
            if not bench.tmr:
                continue
        assert kinds[register][1], f"{register}: never upset from 1 to 0"
    for register in HELD:
        assert kinds[register][2], f"{register}: no effect ended by the next report"
    for register in COUNTERS:
        assert kinds[register][2], f"{register}: no offset ended by count_clr"
    dut._log.info("%d upsets applied, %d not reached (bit never at the wanted value)",
                  len(bench.applied), len(bench.given_up) + len(bench.planned))
    bench.finish("unprotected register upsets")
