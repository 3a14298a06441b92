"""Reference model of the Hsiao SEC-DED code, written from the specification's Code section.

Codewords are plain ints: bits [DATA_W-1:0] the data, bit DATA_W + k check bit k.
A column of H is a CHECK_W-bit int whose bit k is the entry in row k.
"""

from functools import lru_cache

MIN_DATA_W = 8
MAX_DATA_W = 64

CLEAN = "clean"
CORRECTED = "corrected"
UNCORRECTABLE = "uncorrectable"


def _check_data_w(data_w):
    if not MIN_DATA_W <= data_w <= MAX_DATA_W:
        raise ValueError(f"DATA_W {data_w} outside {MIN_DATA_W}..{MAX_DATA_W}")


def check_width(data_w):
    """Smallest r with 2**(r-1) >= data_w + r (the SEC-DED minimum)."""
    check_w = 1
    while 2 ** (check_w - 1) < data_w + check_w:
        check_w += 1
    return check_w


def code_width(data_w):
    return data_w + check_width(data_w)


def _rows(pattern, check_w):
    return [row for row in range(check_w) if (pattern >> row) & 1]


@lru_cache(maxsize=None)
def _columns(data_w):
    _check_data_w(data_w)
    check_w = check_width(data_w)
    row_load = [0] * check_w
    used = set()
    data_cols = []
    for _ in range(data_w):
        # Smallest odd weight, 3 or more, that still has an unused pattern.
        weight = 3
        while True:
            candidates = [p for p in range(1 << check_w)
                          if bin(p).count("1") == weight and p not in used]
            if candidates:
                break
            weight += 2
            if weight > check_w:
                raise ValueError(f"no odd-weight column left for DATA_W {data_w}")
        costs = {p: sum(row_load[row] for row in _rows(p, check_w)) for p in candidates}
        least = min(costs.values())
        cheapest = [p for p in candidates if costs[p] == least]

        def spare_count(pattern):
            loads = list(row_load)
            for row in _rows(pattern, check_w):
                loads[row] += 1
            lightest = min(loads)
            light_mask = sum(1 << row for row in range(check_w) if loads[row] == lightest)
            return sum(1 for other in candidates
                       if other != pattern and other & ~light_mask == 0)

        # Largest spare count, then smallest pattern.
        chosen = min(cheapest, key=lambda p: (-spare_count(p), p))
        used.add(chosen)
        for row in _rows(chosen, check_w):
            row_load[row] += 1
        data_cols.append(chosen)
    return tuple(data_cols + [1 << k for k in range(check_w)])


def columns(data_w):
    """The CODE_W columns of H, data columns first, then the check-bit unit vectors."""
    return list(_columns(data_w))


def row_weights(data_w):
    """Number of ones in each row of H (check columns included), row 0 first."""
    check_w = check_width(data_w)
    return [sum((col >> row) & 1 for col in _columns(data_w)) for row in range(check_w)]


def check_bits(data, data_w):
    """Check bit k is the XOR of the data bits whose column has a 1 in row k."""
    check = 0
    for bit, col in enumerate(_columns(data_w)[:data_w]):
        if (data >> bit) & 1:
            check ^= col
    return check


def encode(data, data_w):
    """The CODE_W-bit codeword of data: data in the low bits, check bits above."""
    data &= (1 << data_w) - 1
    return data | (check_bits(data, data_w) << data_w)


def syndrome(codeword, data_w):
    """H * codeword over GF(2): re-encoded check bits XOR stored check bits."""
    check_w = check_width(data_w)
    data = codeword & ((1 << data_w) - 1)
    stored = (codeword >> data_w) & ((1 << check_w) - 1)
    return check_bits(data, data_w) ^ stored


def flip_mask(syn, data_w):
    """One-hot mask of the bit whose column equals syn; zero if none (or syn is zero)."""
    if syn == 0:
        return 0
    cols = _columns(data_w)
    if syn in cols:
        return 1 << cols.index(syn)
    return 0


def classify(codeword, syn, data_w):
    """Decoder table for a given codeword and syndrome: (status, flip, corrected codeword)."""
    if syn == 0:
        return CLEAN, 0, codeword
    flip = flip_mask(syn, data_w)
    if flip:
        return CORRECTED, flip, codeword ^ flip
    return UNCORRECTABLE, 0, codeword


def decode(codeword, data_w):
    """(status, data, corrected codeword); uncorrectable words come back unchanged."""
    codeword &= (1 << code_width(data_w)) - 1
    status, _, corrected = classify(codeword, syndrome(codeword, data_w), data_w)
    return status, corrected & ((1 << data_w) - 1), corrected
