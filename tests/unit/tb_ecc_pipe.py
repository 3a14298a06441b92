"""cocotb bench for the correction pipeline (stages D, C, S) against a cycle model of the
specification's read-pipeline table and the Hsiao model's decode.

Inputs are driven just after each rising edge and every output is checked at the falling edge.
"""

import random
from dataclasses import dataclass, replace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from model import hsiao

CLOCK_NS = 20
# ecc_status_t is packed {uncorrectable, corrected, clean}, clean in bit 0.
STATUS_BITS = {hsiao.CLEAN: 0b001, hsiao.CORRECTED: 0b010, hsiao.UNCORRECTABLE: 0b100}
STAGES = ("D", "C", "S")


@dataclass(frozen=True)
class Token:
    valid: bool = False
    src_scrub: bool = False
    addr_err: bool = False
    wb_ok: bool = False
    addr: int = 0


INVALID = Token()


@dataclass
class Geometry:
    data_w: int
    addr_w: int

    @property
    def code_w(self):
        return hsiao.code_width(self.data_w)

    @property
    def in_range(self):
        """Addresses treated as below DEPTH; the top quarter stands for out-of-range ones."""
        return (1 << self.addr_w) * 3 // 4

    def pack_token(self, token):
        # token_t is packed {valid, src_scrub, addr_err, wb_ok, addr}.
        return ((int(token.valid) << (self.addr_w + 3)) | (int(token.src_scrub) << (self.addr_w + 2))
                | (int(token.addr_err) << (self.addr_w + 1)) | (int(token.wb_ok) << self.addr_w)
                | token.addr)

    def unpack_token(self, value):
        return Token(valid=bool(value >> (self.addr_w + 3) & 1),
                     src_scrub=bool(value >> (self.addr_w + 2) & 1),
                     addr_err=bool(value >> (self.addr_w + 1) & 1),
                     wb_ok=bool(value >> self.addr_w & 1),
                     addr=value & ((1 << self.addr_w) - 1))

    def pack_snoop(self, snoop_addr, idle_addr=0):
        # snoop_t is packed {valid, addr}; None is no snoop, which still carries idle_addr in its
        # address field: only the valid bit says that no write happened.
        if snoop_addr is None:
            return idle_addr
        return (1 << self.addr_w) | snoop_addr

    @property
    def check_w(self):
        return hsiao.check_width(self.data_w)

    @property
    def corr_bit_w(self):
        """CORR_BIT_W = $clog2(CODE_W)."""
        return (self.code_w - 1).bit_length()

    def unpack_result(self, value):
        # ecc_result_t is packed {token, status, syndrome, corr_bit, data, codeword}.
        codeword = value & ((1 << self.code_w) - 1)
        value >>= self.code_w
        data = value & ((1 << self.data_w) - 1)
        value >>= self.data_w
        corr_bit = value & ((1 << self.corr_bit_w) - 1)
        value >>= self.corr_bit_w
        syndrome = value & ((1 << self.check_w) - 1)
        value >>= self.check_w
        status = value & 0b111
        return self.unpack_token(value >> 3), status, data, codeword, syndrome, corr_bit


def geometry_of(dut):
    code_w = len(dut.mem_rdata)
    data_w = next(width for width in range(hsiao.MIN_DATA_W, hsiao.MAX_DATA_W + 1)
                  if hsiao.code_width(width) == code_w)
    geometry = Geometry(data_w=data_w, addr_w=len(dut.wrp_all_snoop_m) - 1)
    assert len(dut.memp_pipe_token_m) == geometry.addr_w + 4
    assert len(dut.pipe_all_result_s) == (geometry.addr_w + 4 + 3 + geometry.check_w
                                          + geometry.corr_bit_w + data_w + code_w)
    return geometry


@dataclass
class Cycle:
    """Stimulus of one cycle: reset low, the stage-M token, the write snoop address (or None),
    an upset (stage, bit of its packed replica register) forced just after the edge, and the
    address field of an invalid snoop (None: the bench picks one, often a token in flight)."""
    reset: bool = False
    token_m: Token = INVALID
    snoop: int | None = None
    upset: tuple | None = None
    idle_snoop: int | None = None


class PipeModel:
    """Stages D, C, S as the specification's tables describe them, one call per cycle."""

    def __init__(self, data_w):
        self.data_w = data_w
        self.wb_cleared = 0
        self.token = {stage: INVALID for stage in STAGES}
        self.codeword = {"C": 0, "S": 0}

    def clear(self):
        self.token = {stage: INVALID for stage in STAGES}

    def snooped(self, token, snoop):
        if token.valid and snoop is not None and token.addr == snoop:
            self.wb_cleared += token.wb_ok
            return replace(token, wb_ok=False)
        return token

    def result(self, snoop):
        """Expected (token, status bits, data, codeword, syndrome, corr_bit) leaving S this
        cycle; corr_bit is the index of the flipped bit, 0 unless the word was corrected."""
        token = self.snooped(self.token["S"], snoop)
        if not token.valid or token.addr_err:
            return token, 0, 0, 0, 0, 0
        raw = self.codeword["S"]
        status, data, corrected = hsiao.decode(raw, self.data_w)
        syndrome = hsiao.syndrome(raw, self.data_w)
        flip = hsiao.flip_mask(syndrome, self.data_w)
        corr_bit = flip.bit_length() - 1 if status == hsiao.CORRECTED else 0
        return token, STATUS_BITS[status], data, corrected, syndrome, corr_bit

    def step(self, cycle, mem_rdata):
        """Register loads at the rising edge that ends this cycle."""
        if cycle.reset:
            self.clear()
            return
        token_d, token_c = self.token["D"], self.token["C"]
        if token_c.valid and not token_c.addr_err:
            self.codeword["S"] = self.codeword["C"]
        if token_d.valid and not token_d.addr_err:
            self.codeword["C"] = mem_rdata
        # The snoop is compared with stages C and S only: in the snoop cycle stage D never
        # holds a read (the specification's hazard rule).
        self.token = {"S": self.snooped(token_c, cycle.snoop),
                      "C": token_d,
                      "D": cycle.token_m}


class Sram:
    """Small behavioural SRAM: stored codewords of every kind, read one cycle after stage M."""

    def __init__(self, geometry, rng, num_words=40):
        self.geometry = geometry
        self.rng = rng
        self.words = {}
        for addr in rng.sample(range(geometry.in_range), min(num_words, geometry.in_range)):
            self.words[addr] = self.make_word()

    def make_word(self):
        data_w, code_w = self.geometry.data_w, self.geometry.code_w
        codeword = hsiao.encode(self.rng.getrandbits(data_w), data_w)
        kind = self.rng.choice(["clean", "single_data", "single_check", "double", "multi"])
        if kind == "single_data":
            codeword ^= 1 << self.rng.randrange(data_w)
        elif kind == "single_check":
            codeword ^= 1 << self.rng.randrange(data_w, code_w)
        elif kind in ("double", "multi"):
            for bit in self.rng.sample(range(code_w), 2 if kind == "double" else
                                       self.rng.randint(3, 6)):
                codeword ^= 1 << bit
        return codeword

    def addresses(self):
        return list(self.words)

    def read(self, token):
        """mem_rdata in the cycle after token was in M: the stored word, or junk if no read."""
        if token.valid and not token.addr_err:
            return self.words[token.addr]
        return self.rng.getrandbits(self.geometry.code_w)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.geometry = geometry_of(dut)
        self.rng = random.Random(seed)
        # Own generator for the address field of invalid snoops, so that the rest of the
        # stimulus does not depend on it.
        self.idle_rng = random.Random(seed + 1)
        self.last_snoop = 0
        self.idle_hits = 0
        self.sram = Sram(self.geometry, self.rng)
        self.model = PipeModel(self.geometry.data_w)
        self.previous_token_m = INVALID
        self.checked = 0
        self.seen = {"clean": 0, "corrected": 0, "uncorrectable": 0, "addr_err": 0, "valid": 0}
        self.observed = []
        self.corr_bits_seen = set()

    def random_token(self, addr_err_share=0.1):
        addr_err = self.rng.random() < addr_err_share
        if addr_err:
            addr = self.rng.randrange(self.geometry.in_range, 1 << self.geometry.addr_w)
        else:
            addr = self.rng.choice(self.sram.addresses())
        return Token(valid=True, src_scrub=self.rng.random() < 0.5, addr_err=addr_err,
                     wb_ok=self.rng.random() < 0.9, addr=addr)

    def idle_snoop_addr(self, cycle):
        """Address field of an invalid snoop: mostly that of a token in D, C or S (an address the
        design must not match without the valid bit), else the last snoop's address, as a
        write port holding its register would show, or a random in-range address."""
        if cycle.idle_snoop is not None:
            return cycle.idle_snoop
        live = [token.addr for token in self.model.token.values()
                if token.valid and not token.addr_err]
        roll = self.idle_rng.random()
        if live and roll < 0.6:
            return self.idle_rng.choice(live)
        if roll < 0.8:
            return self.last_snoop
        return self.idle_rng.randrange(self.geometry.in_range)

    async def run(self, cycles):
        """Drive each cycle just after its rising edge; check every output at its falling edge."""
        dut = self.dut
        for cycle in cycles:
            await RisingEdge(dut.clk)
            mem_rdata = self.sram.read(self.previous_token_m)
            dut.rst_n.value = 0 if cycle.reset else 1
            dut.memp_pipe_token_m.value = self.geometry.pack_token(cycle.token_m)
            dut.mem_rdata.value = mem_rdata
            if cycle.snoop is None:
                idle_addr = self.idle_snoop_addr(cycle)
                self.idle_hits += sum(1 for token in self.model.token.values()
                                      if token.valid and token.wb_ok and token.addr == idle_addr)
            else:
                idle_addr = 0
                self.last_snoop = cycle.snoop
            dut.wrp_all_snoop_m.value = self.geometry.pack_snoop(cycle.snoop, idle_addr)
            if cycle.reset:
                self.model.clear()
            if cycle.upset is not None:
                # Let the edge's register loads settle before flipping one stored bit.
                await Timer(1, unit="ns")
                stage, bit = cycle.upset
                replicas = getattr(dut, f"u_token_{stage.lower()}_tmr").replica_q
                replicas.value = replicas.value.to_unsigned() ^ (1 << bit)
            await FallingEdge(dut.clk)
            got = self.geometry.unpack_result(dut.pipe_all_result_s.value.to_unsigned())
            self.observed.append(got)
            self.compare(got, self.model.result(cycle.snoop), cycle)
            tmr_err = int(dut.pipe_rep_tmr_err_s.value)
            want_tmr_err = int(cycle.upset is not None)
            assert tmr_err == want_tmr_err, \
                f"checked cycle {self.checked} ({cycle}): pipe_rep_tmr_err_s {tmr_err}"
            self.checked += 1
            self.model.step(cycle, mem_rdata)
            self.previous_token_m = cycle.token_m

    def compare(self, got, want, cycle):
        got_token, got_status, got_data, got_codeword, got_syndrome, got_corr_bit = got
        want_token, want_status, want_data, want_codeword, want_syndrome, want_corr_bit = want
        where = f"checked cycle {self.checked} ({cycle})"
        assert got_token.valid == want_token.valid, f"{where}: result valid {got_token.valid}"
        if not want_token.valid:
            return
        assert got_token == want_token, f"{where}: token {got_token}, model {want_token}"
        assert got_status == want_status, f"{where}: status {got_status:03b}, model {want_status:03b}"
        assert got_data == want_data, f"{where}: data {got_data:#x}, model {want_data:#x}"
        assert got_codeword == want_codeword, \
            f"{where}: codeword {got_codeword:#x}, model {want_codeword:#x}"
        assert got_syndrome == want_syndrome, \
            f"{where}: syndrome {got_syndrome:#x}, model {want_syndrome:#x}"
        assert got_corr_bit == want_corr_bit, \
            f"{where}: corr_bit {got_corr_bit}, model {want_corr_bit}"
        if want_status == STATUS_BITS[hsiao.CORRECTED]:
            self.corr_bits_seen.add(want_corr_bit)
        self.seen["valid"] += 1
        if want_token.addr_err:
            self.seen["addr_err"] += 1
        else:
            name = {bits: name for name, bits in STATUS_BITS.items()}[want_status]
            self.seen[name] += 1

    async def reset(self, cycles=3):
        await self.run([Cycle(reset=True)] * cycles)

    async def drain(self):
        await self.run([Cycle()] * 4)


async def start(dut, seed):
    # Reset is low from power-up, as the system's reset controller holds it; the flops start
    # from random values and the data registers, which reset does not clear, keep them.
    dut.rst_n.value = 0
    dut.memp_pipe_token_m.value = 0
    dut.wrp_all_snoop_m.value = 0
    bench = Bench(dut, seed)
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    await bench.reset()
    return bench


def report(bench, name):
    bench.dut._log.info("%s: %d cycles checked, results seen %s, wb_ok clears by snoops %d, "
                        "invalid snoops on a token in flight %d", name, bench.checked, bench.seen,
                        bench.model.wb_cleared, bench.idle_hits)


@cocotb.test()
async def back_to_back_reads(dut):
    """A token in M every cycle: clean, corrected, uncorrectable and address-error words."""
    bench = await start(dut, seed=101)
    await bench.run([Cycle(token_m=bench.random_token()) for _ in range(400)])
    await bench.drain()
    for kind in ("clean", "corrected", "uncorrectable", "addr_err"):
        assert bench.seen[kind] > 10, bench.seen
    assert bench.seen["valid"] == 400
    report(bench, "back_to_back_reads")


def random_sparse_cycles(bench, count, token_share, snoop_share):
    """Sparse reads and snoops; a snoop never shares a cycle with a stage-M token."""
    cycles = []
    in_flight = []
    for _ in range(count):
        token_m, snoop = INVALID, None
        if bench.rng.random() < token_share:
            token_m = bench.random_token()
        elif bench.rng.random() < snoop_share:
            live = [tok.addr for tok in in_flight if tok.valid and not tok.addr_err]
            if live and bench.rng.random() < 0.6:
                snoop = bench.rng.choice(live)
            else:
                snoop = bench.rng.randrange(bench.geometry.in_range)
        cycles.append(Cycle(token_m=token_m, snoop=snoop))
        in_flight = ([token_m] + in_flight)[:3]
    return cycles


@cocotb.test()
async def sparse_reads_and_snoops(dut):
    """Random gaps between reads, random write snoops, some hitting words in flight."""
    bench = await start(dut, seed=202)
    await bench.run(random_sparse_cycles(bench, 2000, token_share=0.4, snoop_share=0.5))
    await bench.drain()
    for kind in ("clean", "corrected", "uncorrectable", "addr_err"):
        assert bench.seen[kind] > 10, bench.seen
    assert bench.model.wb_cleared > 50, f"only {bench.model.wb_cleared} snoop clears"
    assert bench.idle_hits > 200, f"only {bench.idle_hits} invalid snoops on a token in flight"
    report(bench, "sparse_reads_and_snoops")


@cocotb.test()
async def snoop_clears_wb_ok_in_c_and_s(dut):
    """A write snoop of a read's address while the token is in C or S clears its wb_ok; one
    while it is in D (which the slot order rules out at the top level) leaves it set, as the
    snoop is compared with stages C and S only."""
    bench = await start(dut, seed=303)
    cleared_results = 0
    addresses = bench.sram.addresses()
    for stage_index, stage in enumerate(STAGES):
        for src_scrub in (False, True):
            addr = bench.rng.choice(addresses)
            other = bench.rng.choice([candidate for candidate in addresses if candidate != addr])
            token = Token(valid=True, src_scrub=src_scrub, wb_ok=True, addr=addr)
            # Token in M at cycle 0; it is in D at 1, C at 2, S at 3 (its result leaves S at 3).
            for snoop_addr, cleared in ((addr, stage != "D"), (other, False)):
                cycles = [Cycle(token_m=token), Cycle(), Cycle(), Cycle(), Cycle()]
                cycles[1 + stage_index] = Cycle(snoop=snoop_addr)
                start_index = len(bench.observed)
                await bench.run(cycles)
                result_token = bench.observed[start_index + 3][0]
                assert result_token.valid and result_token.addr == addr, result_token
                assert result_token.wb_ok == (not cleared), \
                    f"snoop {snoop_addr:#x} with the token of {addr:#x} in {stage}: {result_token}"
                cleared_results += cleared
    # A snoop in the cycle after the result left S does not reach back.
    addr = bench.rng.choice(addresses)
    start_index = len(bench.observed)
    await bench.run([Cycle(token_m=Token(valid=True, wb_ok=True, addr=addr)), Cycle(), Cycle(),
                     Cycle(), Cycle(snoop=addr), Cycle()])
    assert bench.observed[start_index + 3][0].wb_ok
    assert cleared_results == 4
    report(bench, "snoop_clears_wb_ok_in_c_and_s")


@cocotb.test()
async def invalid_snoop_keeps_wb_ok(dut):
    """A snoop with its valid bit low is no write: carrying the address of a token in D, C or S,
    in one stage or in all three, it leaves that token's wb_ok set."""
    bench = await start(dut, seed=606)
    addresses = bench.sram.addresses()
    kept = 0
    for stages in [(stage,) for stage in STAGES] + [STAGES]:
        for src_scrub in (False, True):
            addr = bench.rng.choice(addresses)
            token = Token(valid=True, src_scrub=src_scrub, wb_ok=True, addr=addr)
            cycles = [Cycle(token_m=token)] + [Cycle(idle_snoop=addr) if stage in stages
                                               else Cycle() for stage in STAGES] + [Cycle()]
            start_index = len(bench.observed)
            await bench.run(cycles)
            result_token = bench.observed[start_index + 3][0]
            assert result_token.valid and result_token.addr == addr, result_token
            assert result_token.wb_ok, \
                f"invalid snoop of {addr:#x} in {'/'.join(stages)} cleared wb_ok: {result_token}"
            kept += 1
    # Back-to-back reads with every snoop invalid and on an address in flight: none cleared.
    start_index = len(bench.observed)
    tokens = [replace(bench.random_token(addr_err_share=0), wb_ok=True) for _ in range(200)]
    await bench.run([Cycle(token_m=token) for token in tokens])
    await bench.drain()
    results = [got[0] for got in bench.observed[start_index:] if got[0].valid]
    assert len(results) == len(tokens) and all(result.wb_ok for result in results), \
        f"{sum(not result.wb_ok for result in results)} of {len(results)} results lost wb_ok"
    assert kept == 8 and bench.model.wb_cleared == 0, (kept, bench.model.wb_cleared)
    assert bench.idle_hits > 100, f"only {bench.idle_hits} invalid snoops on a token in flight"
    report(bench, "invalid_snoop_keeps_wb_ok")


@cocotb.test()
async def reset_mid_pipeline(dut):
    """Reset asserted with tokens in every stage: in-flight reads are discarded, reads after
    release flow normally."""
    bench = await start(dut, seed=404)
    discarded = 0
    for _ in range(12):
        busy = [Cycle(token_m=bench.random_token()) for _ in range(bench.rng.randint(1, 6))]
        await bench.run(busy)
        reset_len = bench.rng.randint(1, 3)
        start_index = len(bench.observed)
        await bench.run([Cycle(reset=True, token_m=INVALID)] * reset_len)
        # Nothing in flight survives: no valid result in the reset cycles or the three after.
        await bench.run([Cycle()] * 3)
        assert not any(got[0].valid for got in bench.observed[start_index:]), "a token survived"
        discarded += min(len(busy), 3)
        await bench.run(random_sparse_cycles(bench, 20, token_share=0.7, snoop_share=0.5))
    await bench.drain()
    assert bench.seen["valid"] > 100, bench.seen
    report(bench, f"reset_mid_pipeline ({discarded} in-flight reads discarded)")


@cocotb.test()
async def single_replica_upsets(dut):
    """TMR builds only: one flipped bit in one replica of a D, C or S token, in a random cycle,
    leaves the result stream unchanged and raises pipe_rep_tmr_err_s in that cycle alone."""
    bench = await start(dut, seed=505)
    token_w = bench.geometry.addr_w + 4
    replica_w = len(dut.u_token_s_tmr.replica_q)
    assert replica_w == 3 * token_w, f"replica register is {replica_w} bits, not 3 x {token_w}"
    cycles = random_sparse_cycles(bench, 1500, token_share=0.6, snoop_share=0.5)
    upsets = {stage: 0 for stage in STAGES}
    for index in range(2, len(cycles), 3):
        stage = bench.rng.choice(STAGES)
        cycles[index] = replace(cycles[index], upset=(stage, bench.rng.randrange(replica_w)))
        upsets[stage] += 1
    await bench.run(cycles)
    await bench.drain()
    assert min(upsets.values()) > 50, upsets
    report(bench, f"single_replica_upsets ({upsets} upsets)")


@cocotb.test()
async def corr_bit_and_syndrome_every_position(dut):
    """A word with each single-bit error, 0 to CODE_W-1, and with double errors: the result's
    corr_bit names the flipped bit and its syndrome is that bit's column of H; for a double
    error the syndrome is the XOR of the two columns and corr_bit is 0."""
    bench = await start(dut, seed=707)
    geometry = bench.geometry
    data_w, code_w = geometry.data_w, geometry.code_w
    columns = hsiao.columns(data_w)
    addresses = bench.sram.addresses()
    start_index = len(bench.observed)
    expected = []
    for bit in range(code_w):
        addr = addresses[bit % len(addresses)]
        codeword = hsiao.encode(bench.rng.getrandbits(data_w), data_w)
        bench.sram.words[addr] = codeword ^ (1 << bit)
        await bench.run([Cycle(token_m=Token(valid=True, wb_ok=True, addr=addr))] + [Cycle()] * 3)
        expected.append((STATUS_BITS[hsiao.CORRECTED], columns[bit], bit, codeword))
    pairs = [(0, 1), (0, code_w - 1), (data_w - 1, data_w), (data_w, code_w - 1)]
    pairs += [tuple(sorted(bench.rng.sample(range(code_w), 2))) for _ in range(20)]
    for first, second in pairs:
        addr = bench.rng.choice(addresses)
        raw = hsiao.encode(bench.rng.getrandbits(data_w), data_w) ^ (1 << first) ^ (1 << second)
        bench.sram.words[addr] = raw
        await bench.run([Cycle(token_m=Token(valid=True, wb_ok=True, addr=addr))] + [Cycle()] * 3)
        expected.append((STATUS_BITS[hsiao.UNCORRECTABLE], columns[first] ^ columns[second], 0,
                         raw))
    results = [got for got in bench.observed[start_index:] if got[0].valid]
    assert len(results) == len(expected), f"{len(results)} results for {len(expected)} reads"
    for got, (status, syndrome, corr_bit, codeword) in zip(results, expected):
        assert got[1] == status and got[4] == syndrome and got[5] == corr_bit, \
            f"result {got[1:]} expected status {status:03b} syndrome {syndrome:#x} " \
            f"corr_bit {corr_bit}"
        assert got[3] == codeword, f"codeword {got[3]:#x} expected {codeword:#x}"
    assert bench.corr_bits_seen == set(range(code_w)), sorted(bench.corr_bits_seen)
    report(bench, "corr_bit_and_syndrome_every_position")
