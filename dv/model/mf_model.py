# ============================================================================
# mf_model.py : bit-exact matched-filter scores, decisions and words
# ============================================================================

import math
from fractions import Fraction

# ============================================================================
# Formats
# ============================================================================
MAX_TARGETS  = 8
TARGET_W     = 3
SIG_W        = 32
MU_W         = 32
MU_FRAC      = 16
X_W          = 16
VM_W         = 24
EV_W         = 8
EV_MIN       = -48
EV_MAX       = 15
MF_ACC_W     = 47
MF_CONST_W   = 64
MF_CONST_MAX = 1 << 61
MF_F_W       = 64
MF_THR_W     = 32
MF_THR_FRAC  = 16
MF_GEN_W     = 8

REC_TARGET   = 3

DETECT_RX    = 0
DETECT_MF    = 1
DETECT_RX_MF = 2

# Kinds of record a pixel gives
KIND_NONE    = 0
KIND_PIXEL   = 1
KIND_TARGET  = 3


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def fits_signed(value, width):
    return -(1 << (width - 1)) <= value < 1 << (width - 1)


def mu_data_w(targets):
    return MU_W if targets == 0 else max(MU_W + VM_W * targets, MF_CONST_W)


def mu_words(det_bands, targets):
    return det_bands + targets


def const_read_offset(det_bands, words_per_band, target):
    """slot cycle of the read of constant word D + k"""
    return det_bands * words_per_band + target


# ============================================================================
# Lane
# ============================================================================
def lane_acc(x, vm):
    """acc_k = sum over b of vm_kb x x_b for every target; vm is TARGETS x D"""
    x = [int(v) for v in x]
    accs = []
    for row in vm:
        acc = sum(int(m) * v for m, v in zip(row, x))
        assert fits_signed(acc, MF_ACC_W), acc
        accs.append(acc)
    return accs


def mf_const(vm_row, mu):
    """c_k = sum over b of vm_kb x mu_b, exact"""
    c = sum(int(m) * int(u) for m, u in zip(vm_row, mu))
    assert abs(c) < MF_CONST_MAX, c
    return c


def mf_consts(vm, mu):
    return [mf_const(row, mu) for row in vm]


def lane_f(x, vm, consts):
    """F_k = 2^16 acc_k - c_k as the lane forms it"""
    out = []
    for acc, c in zip(lane_acc(x, vm), consts):
        big_f = (acc << MU_FRAC) - c
        assert fits_signed(big_f, MF_F_W), big_f
        out.append(big_f)
    return out


def lane_f_from_mu_words(x, words, det_bands, targets):
    """F_k from the mu RAM image of a half, as the feed and lane read it"""
    _, vm, consts = unpack_mu_ram(words, det_bands, targets)
    return lane_f(x, vm, consts)


def f_value(big_f, ev):
    """exact f_k = F_k x 2^(ev_k - 32)"""
    return Fraction(big_f) * Fraction(2) ** (ev - 32)


# ============================================================================
# Compares
# ============================================================================
def f_at_least(big_f, ev, threshold):
    """f_k >= T / 2^16, exact; T is the signed 32-bit register value"""
    assert fits_signed(threshold, MF_THR_W), threshold
    shift = MF_THR_FRAC - ev
    if shift >= 0:
        return big_f >= threshold << shift
    return big_f << -shift >= threshold


def f_order_key(big_f, ev):
    """key whose order is the order of f_k: sign, bitlen + ev, aligned magnitude"""
    if big_f == 0:
        return (0, 0, 0)
    mag = abs(big_f)
    length = mag.bit_length()
    aligned = mag << (MF_F_W - length)
    if big_f > 0:
        return (1, length + ev, aligned)
    return (-1, -(length + ev), -aligned)


def best_target(big_f, ev, passing):
    """index of the passing target with the largest f_k, lowest k on a tie"""
    best = None
    for k, ok in enumerate(passing):
        if not ok:
            continue
        if best is None or f_order_key(big_f[k], ev[k]) > f_order_key(big_f[best], ev[best]):
            best = k
    return best


# ============================================================================
# Binary32 of f_k
# ============================================================================
def f_to_binary32(big_f, ev):
    """F_k x 2^(ev - 32) to binary32 bits, one rounding to nearest even"""
    if big_f == 0:
        return 0
    sign = 1 if big_f < 0 else 0
    mag = abs(big_f)
    length = mag.bit_length()
    shift = length - 24
    if shift > 0:
        mant = mag >> shift
        rem = mag & ((1 << shift) - 1)
        half = 1 << (shift - 1)
        if rem > half or (rem == half and mant & 1):
            mant += 1
        if mant == 1 << 24:
            mant >>= 1
            shift += 1
    else:
        mant = mag << -shift
    exponent = 23 + shift + ev - 32
    if not -126 <= exponent <= 127:
        raise ValueError(f"f_k exponent {exponent} outside the normal range")
    return (sign << 31) | ((exponent + 127) << 23) | (mant & 0x7FFFFF)


# ============================================================================
# Pixel decisions
# ============================================================================
def valid_targets(mask, stats, targets):
    """targets valid for a pixel: mask bit set and the pixel scored with statistics"""
    return [bool(stats) and bool((mask >> k) & 1) for k in range(targets)]


def target_passes(big_f, ev, mask, stats, masked, thresholds):
    valid = valid_targets(mask, stats, len(big_f))
    return [valid[k] and not masked and f_at_least(big_f[k], ev[k], thresholds[k])
            for k in range(len(big_f))]


def pixel_decision(detect, d, flag_threshold, big_f, ev, mask, stats, masked,
                   mf_thresholds):
    """(kind, target) of the record a pixel gives: KIND_NONE, KIND_PIXEL or KIND_TARGET"""
    if detect not in (DETECT_RX, DETECT_MF, DETECT_RX_MF):
        raise ValueError(f"CTRL.DETECT {detect} is reserved")
    rx_flag = not masked and d >= flag_threshold
    if detect == DETECT_RX:
        return (KIND_PIXEL, None) if rx_flag else (KIND_NONE, None)
    passing = target_passes(big_f, ev, mask, stats, masked, mf_thresholds)
    k = best_target(big_f, ev, passing)
    if k is not None:
        return KIND_TARGET, k
    if detect == DETECT_RX_MF and rx_flag:
        return KIND_PIXEL, None
    return KIND_NONE, None


def mf_excluded(detect, big_f, ev, mask, stats, mf_excl_thresholds):
    """exclusion by f_k, in the MF modes only"""
    if detect == DETECT_RX:
        return False
    valid = valid_targets(mask, stats, len(big_f))
    return any(valid[k] and f_at_least(big_f[k], ev[k], mf_excl_thresholds[k])
               for k in range(len(big_f)))


def pixel_excluded(detect, sat, masked, uncorr, stats, d, excl_threshold,
                   big_f, ev, mask, mf_excl_thresholds):
    """the RX exclusion rules of every mode, and exclusion by f_k"""
    if sat or masked or uncorr or (stats and d >= excl_threshold):
        return True
    return mf_excluded(detect, big_f, ev, mask, stats, mf_excl_thresholds)


def flagged_count(kinds):
    """the summary's flagged count: pixel and target records"""
    return sum(1 for kind in kinds if kind in (KIND_PIXEL, KIND_TARGET))


# ============================================================================
# Target record
# ============================================================================
def pack_target_record(line, target, pixel, f_bits, time_tag, sat=0, uncorr=0,
                       no_stats=0, stale=0, host=0):
    status = (sat << 4) | (uncorr << 3) | (no_stats << 2) | (stale << 1) | host
    return ((REC_TARGET << 126) | ((line & 0x7FF) << 115) | ((target & 0x7) << 112)
            | (status << 107) | ((pixel & 0x7FF) << 96) | ((f_bits & 0xFFFFFFFF) << 64)
            | (time_tag & ((1 << 64) - 1)))


def decode_target_record(record):
    return {
        "type": "target", "line_low": (record >> 115) & 0x7FF,
        "target": (record >> 112) & 0x7,
        "sat": (record >> 111) & 1, "uncorr": (record >> 110) & 1,
        "no_stats": (record >> 109) & 1, "stale": (record >> 108) & 1,
        "host": (record >> 107) & 1, "pixel": (record >> 96) & 0x7FF,
        "score": f"{(record >> 64) & 0xFFFFFFFF:08x}",
        "time_tag": f"{record & ((1 << 64) - 1):016x}",
    }


# ============================================================================
# mu RAM words
# ============================================================================
def pack_mu_word(mu_b, coeffs, targets):
    """band word: mu_b in bits 31:0, vm_kb in bits 32 + 24k + 23 : 32 + 24k"""
    assert 0 <= mu_b < 1 << MU_W, mu_b
    assert len(coeffs) <= targets
    word = mu_b
    for k, vm in enumerate(coeffs):
        assert fits_signed(vm, VM_W), vm
        word |= (vm & ((1 << VM_W) - 1)) << (MU_W + VM_W * k)
    return word


def unpack_mu_word(word, targets):
    mu_b = word & ((1 << MU_W) - 1)
    coeffs = [signed(word >> (MU_W + VM_W * k), VM_W) for k in range(targets)]
    return mu_b, coeffs


def pack_const_word(c):
    assert abs(c) < MF_CONST_MAX, c
    return c & ((1 << MF_CONST_W) - 1)


def unpack_const_word(word):
    return signed(word, MF_CONST_W)


def mu_ram_image(mu, vm, targets, consts=None):
    """D + TARGETS words of a half; consts default to c_k of the mantissas"""
    det_bands = len(mu)
    vm = [list(row) for row in vm] + [[0] * det_bands] * (targets - len(vm))
    if consts is None:
        consts = mf_consts(vm, mu)
    consts = list(consts) + [0] * (targets - len(consts))
    words = [pack_mu_word(int(mu[b]), [vm[k][b] for k in range(targets)], targets)
             for b in range(det_bands)]
    words += [pack_const_word(c) for c in consts[:targets]]
    width = mu_data_w(targets)
    assert all(w >> width == 0 for w in words)
    return words


def unpack_mu_ram(words, det_bands, targets):
    """(mu, vm, consts) of a mu RAM image"""
    mu, columns = [], []
    for b in range(det_bands):
        mu_b, coeffs = unpack_mu_word(words[b], targets)
        mu.append(mu_b)
        columns.append(coeffs)
    vm = [[columns[b][k] for b in range(det_bands)] for k in range(targets)]
    consts = [unpack_const_word(words[det_bands + k]) for k in range(targets)]
    return mu, vm, consts


# ============================================================================
# Host-loaded filters
# ============================================================================
def quantize_filter(values):
    """float v_k to 24-bit mantissas vm_kb and ev_k, v = vm x 2^(ev - 16)"""
    peak = max(abs(float(v)) for v in values)
    if peak == 0.0:
        return [0] * len(values), EV_MIN
    _, exp2 = math.frexp(peak)
    ev = max(EV_MIN, exp2 - VM_W + MU_FRAC + 1)
    limit = 1 << (VM_W - 1)
    while True:
        vm = [int(round(math.ldexp(float(v), MU_FRAC - ev))) for v in values]
        if all(-limit <= m < limit for m in vm):
            break
        ev += 1
    if ev > EV_MAX:
        raise ValueError(f"filter exponent {ev} above EV_MAX")
    return vm, ev


def quantize_signature(values):
    """detection-band spectrum to unsigned 16.16 words"""
    top = (1 << SIG_W) - 1
    return [int(min(max(round(float(v) * (1 << MU_FRAC)), 0), top)) for v in values]
