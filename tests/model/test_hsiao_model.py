"""Checks of the Hsiao model against the specification's Code section, without a simulator."""

import itertools
import random
import re
from pathlib import Path

import galois
import numpy as np
import pytest

from model import hsiao

SPEC = Path(__file__).resolve().parents[2] / "doc" / "spec.rst"
WIDTHS = [8, 16, 32, 64]
EXPECTED_CHECK_W = {8: 5, 16: 6, 32: 7, 64: 8}
GF2 = galois.GF(2)


def weight(value):
    return bin(value).count("1")


def h_matrix(data_w):
    """H as a galois GF(2) array, CHECK_W rows by CODE_W columns."""
    cols = hsiao.columns(data_w)
    check_w = hsiao.check_width(data_w)
    return GF2([[(col >> row) & 1 for col in cols] for row in range(check_w)])


@pytest.mark.parametrize("data_w", WIDTHS)
def test_geometry(data_w):
    check_w = hsiao.check_width(data_w)
    assert check_w == EXPECTED_CHECK_W[data_w]
    # SEC-DED minimum: one check bit fewer would not satisfy the bound.
    assert 2 ** (check_w - 1) >= data_w + check_w
    assert 2 ** (check_w - 2) < data_w + check_w - 1
    cols = hsiao.columns(data_w)
    assert len(cols) == data_w + check_w
    assert cols[data_w:] == [1 << k for k in range(check_w)]
    assert all(0 < col < (1 << check_w) for col in cols)
    assert len(set(cols)) == len(cols), "columns not distinct"
    assert all(weight(col) % 2 == 1 for col in cols), "even-weight column"
    data_weights = [weight(col) for col in cols[:data_w]]
    assert all(column_weight >= 3 for column_weight in data_weights)
    assert data_weights == sorted(data_weights), "a weight-5 column before a weight-3 one"
    # Weight-3 columns are used up before any weight-5 one is taken.
    num_weight3 = len(list(itertools.combinations(range(check_w), 3)))
    assert data_weights.count(3) == min(data_w, num_weight3)
    rows = hsiao.row_weights(data_w)
    assert sum(rows) == sum(weight(col) for col in cols)
    assert max(rows) - min(rows) <= 1, f"row weights {rows} not balanced"
    print(f"DATA_W {data_w}: CHECK_W {check_w}, row weights {rows}")


def test_weight_five_at_64():
    data_weights = [weight(col) for col in hsiao.columns(64)[:64]]
    assert data_weights == [3] * 56 + [5] * 8


@pytest.mark.parametrize("data_w", WIDTHS)
def test_minimum_distance_four(data_w):
    matrix = h_matrix(data_w)
    code_w = hsiao.code_width(data_w)
    triples = 0
    for triple in itertools.combinations(range(code_w), 3):
        assert np.linalg.matrix_rank(matrix[:, list(triple)]) == 3, f"columns {triple} dependent"
        triples += 1
    assert triples == code_w * (code_w - 1) * (code_w - 2) // 6
    # Some four columns sum to zero: the distance is exactly four.
    cols = hsiao.columns(data_w)
    index = {col: pos for pos, col in enumerate(cols)}
    quad = next((first, second, third, index[cols[first] ^ cols[second] ^ cols[third]])
                for first, second, third in itertools.combinations(range(code_w), 3)
                if index.get(cols[first] ^ cols[second] ^ cols[third], -1) > third)
    assert np.linalg.matrix_rank(matrix[:, list(quad)]) == 3
    # Full rank: every syndrome value is reachable.
    assert np.linalg.matrix_rank(matrix) == hsiao.check_width(data_w)
    print(f"DATA_W {data_w}: {triples} column triples independent, columns {quad} dependent")


def data_words(data_w):
    rng = random.Random(1000 + data_w)
    ones = (1 << data_w) - 1
    return [0, ones, 0x5555555555555555 & ones] + [rng.getrandbits(data_w) for _ in range(3)]


@pytest.mark.parametrize("data_w", WIDTHS)
def test_every_single_and_double_error(data_w):
    code_w = hsiao.code_width(data_w)
    singles = doubles = 0
    words = data_words(data_w)
    for data in words:
        good = hsiao.encode(data, data_w)
        assert good & ((1 << data_w) - 1) == data
        assert hsiao.syndrome(good, data_w) == 0
        assert hsiao.decode(good, data_w) == (hsiao.CLEAN, data, good)
        for bit in range(code_w):
            assert hsiao.decode(good ^ (1 << bit), data_w) == (hsiao.CORRECTED, data, good), bit
            singles += 1
        for first, second in itertools.combinations(range(code_w), 2):
            bad = good ^ (1 << first) ^ (1 << second)
            assert hsiao.decode(bad, data_w) == (hsiao.UNCORRECTABLE, bad & ((1 << data_w) - 1),
                                                 bad), (first, second)
            syn = hsiao.syndrome(bad, data_w)
            assert syn != 0 and weight(syn) % 2 == 0
            doubles += 1
    per_word = (code_w, code_w * (code_w - 1) // 2)
    print(f"DATA_W {data_w}: {len(words)} data words x ({per_word[0]} single + {per_word[1]}"
          f" double) patterns: {singles} single errors corrected, {doubles} double errors"
          " detected")
    assert singles == len(words) * per_word[0]
    assert doubles == len(words) * per_word[1]
    if data_w == 32:
        assert per_word == (39, 741)


@pytest.mark.parametrize("data_w", WIDTHS)
def test_every_syndrome_classified(data_w):
    cols = hsiao.columns(data_w)
    check_w = hsiao.check_width(data_w)
    codeword = hsiao.encode(0xA5A5A5A5A5A5A5A5, data_w)
    unmatched = 0
    for syn in range(1 << check_w):
        status, flip, corrected = hsiao.classify(codeword, syn, data_w)
        if syn == 0:
            assert (status, flip, corrected) == (hsiao.CLEAN, 0, codeword)
        elif syn in cols:
            assert status == hsiao.CORRECTED and flip == 1 << cols.index(syn)
            assert corrected == codeword ^ flip
        else:
            assert (status, flip, corrected) == (hsiao.UNCORRECTABLE, 0, codeword)
            unmatched += 1
    assert unmatched == (1 << check_w) - 1 - len(cols)


def spec_h32():
    """Columns and row weights of the matrix the specification prints for DATA_W = 32."""
    text = SPEC.read_text()
    section = text.split("H for DATA_W = 32", 1)[1]
    hex_block = section.split("Data columns 0 to 31 as patterns (hex)::", 1)[1]
    hex_block = hex_block.split("The matrix", 1)[0]
    hex_columns = [int(tok, 16) for tok in hex_block.split()]
    rows = {}
    for match in re.finditer(r"^\s+(\d)\s+([01]{8}) ([01]{8}) ([01]{8}) ([01]{8})\s+([01]{7})"
                             r"\s+(\d+)\s*$", section, re.MULTILINE):
        row = int(match.group(1))
        data_bits = "".join(match.group(2, 3, 4, 5))
        rows[row] = (data_bits, match.group(6), int(match.group(7)))
    return hex_columns, rows


def test_spec_matrix_for_32():
    hex_columns, rows = spec_h32()
    cols = hsiao.columns(32)
    assert len(hex_columns) == 32
    assert hex_columns == cols[:32]
    assert sorted(rows) == list(range(7))
    weights = hsiao.row_weights(32)
    for row, (data_bits, check_bits, row_weight) in rows.items():
        # Data bit 31 on the left; check 6..0.
        model_data = "".join(str((cols[bit] >> row) & 1) for bit in range(31, -1, -1))
        model_check = "".join(str((cols[32 + check] >> row) & 1) for check in range(6, -1, -1))
        assert data_bits == model_data, f"row {row}"
        assert check_bits == model_check, f"row {row}"
        assert row_weight == weights[row] == data_bits.count("1") + check_bits.count("1")
    # The printed row table and the printed hex list describe the same matrix.
    for bit in range(32):
        from_rows = sum(int(rows[row][0][31 - bit]) << row for row in range(7))
        assert from_rows == hex_columns[bit]
    print(f"specification's H for DATA_W 32 matches the model: columns and row weights {weights}")


def test_illegal_width():
    for data_w in (7, 65):
        with pytest.raises(ValueError):
            hsiao.columns(data_w)
