"""Reference model and port packing for the resampler testbench."""
from math import gcd

import numpy as np
from scipy.signal import upfirdn

NUM_STREAMS = 8
TAPS_MAX = 48
COEF_SETS = 8
COEF_W = 18
SAMPLE_W = 16
LANES = 4
ACC_W = 40
RATIO_MAX = 8
RATIO_W = 4
TAP_COUNT_W = 7
PHASE_W = 3
OBUF_DEPTH = 32
FIFO_WORDS = 16

# Grant to block_valid_o, as stated by the engine
LATENCY = 8

CFG_FIELDS = [("rate", 2), ("packing", 2), ("interp", 4), ("decim", 4), ("coef_set", 3),
              ("phase", PHASE_W), ("delay_drop", 6), ("early_limit", 24), ("late_limit", 24),
              ("timing_advance", 24), ("arm_frame", 16), ("gain", 18)]
CFG_W = sum(width for _, width in CFG_FIELDS)
WORD_W = 2 * LANES + 2 * LANES * SAMPLE_W
BLOCK_W = 3 + RATIO_W + 2 + 2 * RATIO_MAX * ACC_W
SWITCH_FIELDS = [("rate", 2), ("interp", 4), ("decim", 4), ("coef_set", 3), ("phase", PHASE_W),
                 ("gain", 18)]
SWITCH_W = sum(width for _, width in SWITCH_FIELDS)

COPRIME_PAIRS = [(l, m) for l in range(1, RATIO_MAX + 1) for m in range(1, RATIO_MAX + 1)
                 if gcd(l, m) == 1]


def pack_cfg(interp, decim, coef_set, phase=0, rate=0):
    values = {"rate": rate, "interp": interp, "decim": decim, "coef_set": coef_set,
              "phase": phase, "gain": 0x20000}
    word = 0
    for name, width in CFG_FIELDS:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def pack_switch_cfg(interp, decim, coef_set, phase=0, rate=0, gain=0x20000):
    values = {"rate": rate, "interp": interp, "decim": decim, "coef_set": coef_set,
              "phase": phase, "gain": gain}
    word = 0
    for name, width in SWITCH_FIELDS:
        word = (word << width) | (values[name] & ((1 << width) - 1))
    return word


def pack_word(i_samples, q_samples, tags, flags=None):
    flags = flags or [False] * LANES
    word = 0
    flag_base = 2 * LANES * SAMPLE_W
    for lane in range(LANES):
        word |= (int(q_samples[lane]) & 0xFFFF) << (SAMPLE_W * lane)
        word |= (int(i_samples[lane]) & 0xFFFF) << (LANES * SAMPLE_W + SAMPLE_W * lane)
        word |= (1 if flags[lane] else 0) << (flag_base + lane)
        word |= (1 if tags[lane] else 0) << (flag_base + LANES + lane)
    return word


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def unpack_block(word):
    q_sum = [signed(word >> (ACC_W * l), ACC_W) for l in range(RATIO_MAX)]
    i_sum = [signed(word >> (RATIO_MAX * ACC_W + ACC_W * l), ACC_W) for l in range(RATIO_MAX)]
    base = 2 * RATIO_MAX * ACC_W
    switched = (word >> base) & 1
    start = (word >> (base + 1)) & 1
    count = (word >> (base + 2)) & 0xF
    stream = (word >> (base + 2 + RATIO_W)) & 0x7
    return stream, count, start, switched, i_sum, q_sum


def pack_coefs(sets):
    word = 0
    for c, taps in enumerate(sets):
        for t, value in enumerate(taps):
            word |= (int(value) & ((1 << COEF_W) - 1)) << ((c * TAPS_MAX + t) * COEF_W)
    return word


def pack_tap_counts(counts):
    word = 0
    for c, count in enumerate(counts):
        word |= (count & ((1 << TAP_COUNT_W) - 1)) << (c * TAP_COUNT_W)
    return word


def extra_delay(interp, decim):
    """D = p L with p = floor((L - 1) M / L)."""
    return ((interp - 1) * decim // interp) * interp


def resample(x, taps, interp, decim, outputs, phase=0):
    """y = upfirdn(h', x, L, M) with h' = h behind D + phase zeros, first `outputs` samples.

    Every value stays far below 2**53, so the float sums of scipy are exact
    integers; the model checks that before handing them out.
    """
    h_prime = np.concatenate([np.zeros(extra_delay(interp, decim) + phase, dtype=np.int64),
                              np.asarray(taps, dtype=np.int64)])
    y = upfirdn(h_prime, np.asarray(x, dtype=np.int64), interp, decim)
    assert np.all(np.abs(y) < 2.0 ** 52)
    exact = np.rint(y).astype(np.int64)
    assert np.all(exact == y)
    if len(exact) < outputs:
        exact = np.concatenate([exact, np.zeros(outputs - len(exact), dtype=np.int64)])
    return [int(v) for v in exact[:outputs]]


def switch_outputs(x, taps, interp, decim, first, outputs, phase=0):
    """y2 of a switch at input `first`: the new blocks from the flagged sample on.

    With z = (-first) mod M and x' = x behind z zeros, u = upfirdn(h', x', L, M)
    under the new configuration, and y2[m] = u[m + L (first + z) / M].
    """
    pad = (-first) % decim
    x_prime = [0] * pad + list(x)
    start = interp * (first + pad) // decim
    return resample(x_prime, taps, interp, decim, start + outputs, phase)[start:]


def branch_of(interp, decim, phase, n):
    """Polyphase branch of output n: (n M - D - phase) mod L."""
    return (n * decim - extra_delay(interp, decim) - phase) % interp
