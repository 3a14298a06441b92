"""cocotb benches for the combinational Hsiao encoder and decoder against the reference model."""

import itertools
import random

import cocotb
from cocotb.triggers import Timer

from model import hsiao

SETTLE_NS = 1
# ecc_status_t is packed {uncorrectable, corrected, clean}, clean in bit 0.
STATUS_BITS = {hsiao.CLEAN: 0b001, hsiao.CORRECTED: 0b010, hsiao.UNCORRECTABLE: 0b100}


def decoder_width(dut):
    code_w = len(dut.codeword_in)
    check_w = len(dut.syndrome_in)
    return code_w - check_w


@cocotb.test()
async def encoder_matches_model(dut):
    """check_out against the model: corner words, every walking one, random words."""
    data_w = len(dut.data_in)
    check_w = hsiao.check_width(data_w)
    assert len(dut.check_out) == check_w, f"check_out is {len(dut.check_out)} bits, not {check_w}"
    rng = random.Random(7 + data_w)
    ones = (1 << data_w) - 1
    words = [0, ones]
    words += [1 << bit for bit in range(data_w)]
    words += [ones ^ (1 << bit) for bit in range(data_w)]
    words += [rng.getrandbits(data_w) for _ in range(2000)]
    for data in words:
        dut.data_in.value = data
        await Timer(SETTLE_NS, unit="ns")
        got = dut.check_out.value.to_unsigned()
        want = hsiao.encode(data, data_w) >> data_w
        assert got == want, f"data {data:#x}: check_out {got:#x}, model {want:#x}"
    dut._log.info("DATA_W %d: %d data words encoded as the model says", data_w, len(words))


async def check_decode(dut, data_w, codeword, syn):
    """Drive one codeword and syndrome and compare every output with the model's table."""
    dut.codeword_in.value = codeword
    dut.syndrome_in.value = syn
    await Timer(SETTLE_NS, unit="ns")
    status, flip, corrected = hsiao.classify(codeword, syn, data_w)
    got_flip = dut.flip_out.value.to_unsigned()
    got_codeword = dut.codeword_out.value.to_unsigned()
    got_status = dut.status_out.value.to_unsigned()
    where = f"codeword {codeword:#x} syndrome {syn:#x}"
    assert got_status == STATUS_BITS[status], f"{where}: status {got_status:03b}, model {status}"
    assert got_flip == flip, f"{where}: flip_out {got_flip:#x}, model {flip:#x}"
    assert got_codeword == corrected, f"{where}: codeword_out {got_codeword:#x}, model {corrected:#x}"
    return status


@cocotb.test()
async def decoder_every_single_and_double_error(dut):
    """Every weight-one and weight-two error on several data words, check bits included."""
    data_w = decoder_width(dut)
    code_w = hsiao.code_width(data_w)
    assert len(dut.codeword_in) == code_w and len(dut.syndrome_in) == hsiao.check_width(data_w)
    rng = random.Random(11 + data_w)
    ones = (1 << data_w) - 1
    words = [0, ones, rng.getrandbits(data_w), rng.getrandbits(data_w)]
    counts = {hsiao.CLEAN: 0, hsiao.CORRECTED: 0, hsiao.UNCORRECTABLE: 0}
    check_bit_singles = 0
    for data in words:
        good = hsiao.encode(data, data_w)
        counts[await check_decode(dut, data_w, good, hsiao.syndrome(good, data_w))] += 1
        for bit in range(code_w):
            bad = good ^ (1 << bit)
            status = await check_decode(dut, data_w, bad, hsiao.syndrome(bad, data_w))
            assert status == hsiao.CORRECTED
            assert (await read_codeword_out(dut)) == good
            check_bit_singles += bit >= data_w
            counts[status] += 1
        for first, second in itertools.combinations(range(code_w), 2):
            bad = good ^ (1 << first) ^ (1 << second)
            status = await check_decode(dut, data_w, bad, hsiao.syndrome(bad, data_w))
            assert status == hsiao.UNCORRECTABLE
            counts[status] += 1
    singles = len(words) * code_w
    doubles = len(words) * code_w * (code_w - 1) // 2
    assert counts == {hsiao.CLEAN: len(words), hsiao.CORRECTED: singles,
                      hsiao.UNCORRECTABLE: doubles}, counts
    assert check_bit_singles == len(words) * hsiao.check_width(data_w)
    dut._log.info("DATA_W %d: %d data words, %d single errors corrected (%d in check bits), "
                  "%d double errors flagged uncorrectable", data_w, len(words), singles,
                  check_bit_singles, doubles)


async def read_codeword_out(dut):
    return dut.codeword_out.value.to_unsigned()


@cocotb.test()
async def decoder_three_or_more_errors(dut):
    """Random words with three to seven flipped bits: classified as the model says."""
    data_w = decoder_width(dut)
    code_w = hsiao.code_width(data_w)
    rng = random.Random(13 + data_w)
    counts = {hsiao.CLEAN: 0, hsiao.CORRECTED: 0, hsiao.UNCORRECTABLE: 0}
    for _ in range(3000):
        good = hsiao.encode(rng.getrandbits(data_w), data_w)
        bad = good
        for bit in rng.sample(range(code_w), rng.randint(3, 7)):
            bad ^= 1 << bit
        counts[await check_decode(dut, data_w, bad, hsiao.syndrome(bad, data_w))] += 1
    # Odd weights alias onto columns, even weights never do: both outcomes must occur.
    assert counts[hsiao.CORRECTED] > 0 and counts[hsiao.UNCORRECTABLE] > 0, counts
    dut._log.info("DATA_W %d: multi-bit errors classified %s", data_w, counts)


@cocotb.test()
async def decoder_every_syndrome(dut):
    """The decoder acts on syndrome_in alone: every syndrome value against arbitrary codewords."""
    data_w = decoder_width(dut)
    code_w = hsiao.code_width(data_w)
    check_w = hsiao.check_width(data_w)
    cols = hsiao.columns(data_w)
    rng = random.Random(17 + data_w)
    unmatched = 0
    for codeword in (0, (1 << code_w) - 1, rng.getrandbits(code_w), rng.getrandbits(code_w)):
        for syn in range(1 << check_w):
            status = await check_decode(dut, data_w, codeword, syn)
            if syn != 0 and syn not in cols:
                assert status == hsiao.UNCORRECTABLE
                unmatched += 1
    assert unmatched == 4 * ((1 << check_w) - 1 - code_w)
    dut._log.info("DATA_W %d: all %d syndromes on 4 codewords, %d matching no column",
                  data_w, 1 << check_w, unmatched)
