# ============================================================================
# secded_model.py : reference Hsiao SECDED code
# ============================================================================

import random


def check_width(data_w):
    r = 2
    while (1 << (r - 1)) - r < data_w:
        r += 1
    return r


def _rotations(pattern, r):
    mask = (1 << r) - 1
    seen = []
    p = pattern
    while p not in seen:
        seen.append(p)
        p = ((p << 1) | (p >> (r - 1))) & mask
    return seen


def columns(data_w):
    """Data columns of the parity-check matrix, as integers over r rows."""
    r = check_width(data_w)
    cols = []
    for weight in range(3, r + 1, 2):
        for pattern in range(1, 1 << r):
            if bin(pattern).count("1") != weight:
                continue
            orbit = _rotations(pattern, r)
            if min(orbit) != pattern:
                continue
            cols.extend(orbit)
    return cols[:data_w]


class Code:
    def __init__(self, data_w):
        self.data_w = data_w
        self.check_w = check_width(data_w)
        self.code_w = data_w + self.check_w
        self.cols = columns(data_w)

    def check(self, data):
        syndrome = 0
        for j, col in enumerate(self.cols):
            if (data >> j) & 1:
                syndrome ^= col
        return syndrome

    def encode(self, data):
        return (self.check(data) << self.data_w) | data

    def bit_column(self, bit):
        """Syndrome of a flip of codeword bit `bit`."""
        if bit < self.data_w:
            return self.cols[bit]
        return 1 << (bit - self.data_w)

    def row_weights(self):
        return [sum((c >> i) & 1 for c in self.cols) for i in range(self.check_w)]


def random_word(rng: random.Random, width):
    return rng.getrandbits(width)
