# ============================================================================
# ingest_ref.py : reference binning and transposer words for ingest tests
# ============================================================================
"""Transposer contents of one line, computed from the number formats alone."""

import random

SAMPLE_BITS = 14
X_MASK = 0xFFFF
TP_SAT_LSB = 64
TP_UNC_LSB = 68
TP_MASK_LSB = 72


def is_saturated(sample, sat_level):
    return sample >= sat_level or (sample >> SAMPLE_BITS) != 0


def identity_map(det_bands):
    return [(b, 1) for b in range(det_bands)]


def random_map(rng, det_bands, in_bands, max_width=4):
    """Increasing, non-overlapping runs with random widths and skipped bands."""
    while True:
        widths = [rng.randint(1, max_width) for _ in range(det_bands)]
        if sum(widths) <= in_bands:
            break
    spare = in_bands - sum(widths)
    gaps = [0] * (det_bands + 1)
    for _ in range(spare):
        gaps[rng.randrange(det_bands + 1)] += 1
    runs = []
    band = gaps[0]
    for b in range(det_bands):
        runs.append((band, widths[b]))
        band += widths[b] + gaps[b + 1]
    return runs


def map_is_valid(runs, in_bands):
    end = 0
    for first, width in runs:
        if not 1 <= width <= 4 or first < end or first + width > in_bands:
            return False
        end = first + width
    return True


def encode_entry(first, width):
    return ((width - 1) << 8) | first


def random_line(rng, pixels, in_bands, sat_level, hot=0.02):
    """samples[band][pixel], mostly 14-bit, some at or above saturation."""
    line = []
    for _ in range(in_bands):
        row = []
        for _ in range(pixels):
            roll = rng.random()
            if roll < hot:
                row.append(rng.randint(0, 0xFFFF))
            elif roll < 2 * hot:
                row.append(min(sat_level + rng.randint(0, 20), 0x3FFF))
            else:
                row.append(rng.randint(0, (1 << SAMPLE_BITS) - 1))
        line.append(row)
    return line


def line_beats(samples, pixels):
    """Band-major beats, four samples each, lowest pixel in bits 15:0."""
    beats = []
    for row in samples:
        for word in range(pixels // 4):
            value = 0
            for n in range(4):
                value |= row[4 * word + n] << (16 * n)
            beats.append(value)
    return beats


def transposer_words(samples, runs, mask_bits, sat_level, pixels):
    """Expected word at every address band * PIXELS/4 + word."""
    words = {}
    per_band = pixels // 4
    for b, (first, width) in enumerate(runs):
        for word in range(per_band):
            value = 0
            for n in range(4):
                p = 4 * word + n
                bins = [samples[first + i][p] for i in range(width)]
                x = sum(bins) & X_MASK
                sat = any(is_saturated(s, sat_level) for s in bins)
                value |= x << (16 * n)
                value |= int(sat) << (TP_SAT_LSB + n)
                value |= mask_bits[p] << (TP_MASK_LSB + n)
            words[b * per_band + word] = value
    return words


def mask_table(mask_bits):
    """Mask table words, bit i of word w = pixel 32w + i."""
    count = (len(mask_bits) + 31) // 32
    table = [0] * count
    for p, bit in enumerate(mask_bits):
        table[p // 32] |= bit << (p % 32)
    return table


def random_mask(rng, pixels, density=0.1):
    return [int(rng.random() < density) for _ in range(pixels)]
