# Rational resampler, aligner gain and output cadence

from fractions import Fraction
from math import gcd

import numpy as np

D_ALIGN = 64
CPS = {0: 4, 1: 8, 2: 16}
COEF_BITS = 18
MAX_TAPS = 48
GAIN_UNITY = 0x20000
OUT_MIN = -32768
OUT_MAX = 32767


def branch_delay(L, M):
    return (L - 1) * M // L


def prefix_delay(L, M):
    return branch_delay(L, M) * L


def upfirdn_exact(taps, x, L, M, n_out=None, phase=0):
    """y = upfirdn(h', x, L, M) with h' = taps preceded by p x L + phase zeros, in Python integers.

    y[j] = sum over k of h[r + kL] x[q - p - k] with q = floor((jM - phase) / L) and r = (jM - phase) mod L, so
    output j is taken from branch (jM - D - phase) mod L.
    """
    taps = [int(t) for t in taps]
    x = [int(v) for v in x]
    p = branch_delay(L, M)
    if n_out is None:
        n_out = ((len(x) - 1) * L + len(taps) + p * L + phase) // M + 1
    y = []
    for j in range(n_out):
        q, r = divmod(j * M - phase, L)
        acc = 0
        for k, tap in enumerate(taps[r::L]):
            i = q - p - k
            if 0 <= i < len(x):
                acc += tap * x[i]
        y.append(acc)
    return y


def upfirdn_int64(taps, x, L, M, n_out, phase=0):
    """Vectorized form of upfirdn_exact for long sequences; exact while sums stay inside int64."""
    taps = np.asarray(taps, dtype=np.int64)
    x = np.asarray(x, dtype=np.int64)
    p = branch_delay(L, M)
    j = np.arange(n_out, dtype=np.int64)
    q, r = np.divmod(j * M - phase, L)
    y = np.zeros(n_out, dtype=np.int64)
    for k in range((len(taps) + L - 1) // L):
        tap_index = r + k * L
        i = q - p - k
        use = (tap_index < len(taps)) & (i >= 0) & (i < len(x))
        y[use] += taps[tap_index[use]] * x[i[use]]
    return y


def outputs_from_flag(taps, x, L, M, flag, count, phase=0):
    """y2[0] to y2[count - 1] of the blocks from the flagged input x[flag] on.

    y2[m] = u[m + L j' / M] with u = upfirdn(h', x', L, M), where x' is x preceded by z = (-flag) mod M zeros
    and j' = flag + z. Inputs older than the taps can reach are left out in whole blocks of x', which keeps
    the block phase and saves computing u from the start."""
    if flag == 0:
        return upfirdn_int64(taps, x, L, M, count, phase)
    pad = (-flag) % M
    shifted = flag + pad
    # the phase moves the branch pointer back by up to ceil(phase / L) inputs
    reach = branch_delay(L, M) + -(-phase // L) + (len(taps) - 1) // L + 1
    start = shifted - -(-reach // M) * M
    x = np.asarray(x, dtype=np.int64)
    window = np.zeros(max(0, pad + len(x) - start), dtype=np.int64)
    # window[i] is x'[start + i], and x'[i] is x[i - pad]
    first = max(0, start - pad)
    if first < len(x):
        window[first + pad - start:] = x[first:]
    skip = L * (shifted - start) // M
    return upfirdn_int64(taps, window, L, M, skip + count, phase)[skip:]


def round_half_even_shift(value, shift):
    """value / 2**shift rounded to the nearest integer, ties to even."""
    quotient, remainder = divmod(value, 1 << shift)
    half = 1 << (shift - 1)
    if remainder > half or (remainder == half and quotient & 1):
        quotient += 1
    return quotient


def align(y, gain):
    """Apply gain, round v / 2**34 once and saturate. Returns the value and whether it saturated."""
    rounded = round_half_even_shift(int(y) * int(gain), 34)
    if rounded > OUT_MAX:
        return OUT_MAX, True
    if rounded < OUT_MIN:
        return OUT_MIN, True
    return rounded, False


def output_offset(k, L, M, cps):
    """Cycles from output sample 0 of a frame to output sample k: ceil(k M cps / L)."""
    return -((-k * M * cps) // L)


def check_ratio(L, M):
    return 1 <= L <= 8 and 1 <= M <= 8 and gcd(L, M) == 1


def check_phase(M, phase, tap_count):
    """The phase must lie below M, and the set shifted by it must fit the 48 taps of the engine."""
    return 0 <= phase < M and tap_count + phase <= MAX_TAPS


def block_load(streams):
    """Sum of the block rates of (rate code, M) pairs as an exact fraction of the radio clock."""
    return sum((Fraction(1, CPS[rate] * M) for rate, M in streams), Fraction(0))


def quantize_taps(values):
    """Float taps to 18-bit signed integers with 17 fraction bits."""
    scaled = np.round(np.asarray(values, dtype=np.float64) * (1 << 17)).astype(np.int64)
    return [int(v) for v in np.clip(scaled, -(1 << 17), (1 << 17) - 1)]


def design_taps(L, M, count=48, cutoff=0.45):
    """Windowed-sinc lowpass for an L/M resampler with passband gain L, quantized."""
    from scipy.signal import firwin
    band = min(1.0 / L, 1.0 / M) * 2 * cutoff
    return quantize_taps(firwin(count, band) * L)
