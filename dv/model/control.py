# Enable checks of a stream

from fractions import Fraction

from playout import LATE_MIN
from resampler import CPS, D_ALIGN, MAX_TAPS, check_phase, check_ratio
from switch import (REFUSE_BUDGET, REFUSE_DELAY, REFUSE_OUTPUT_RATE, REFUSE_PERIOD, REFUSE_PHASE, REFUSE_RATE,
                    REFUSE_RATIO, REFUSE_TAPS, block_rate, stream_load)
from timebase import frame_distance

PACKINGS = (0, 1, 2)

REFUSE_PACKING = "packing code not listed"
REFUSE_LIMITS = "late limit below LATE_MIN or early limit not above it"
REFUSE_ADVANCE = "TA + D_align not below P"
REFUSE_ARM = "arm frame not 2 to 32,767 frames ahead"
REFUSE_NOT_STOPPED = "stream not stopped or radio side busy"


def enable_refusals(cfg, tap_counts, period, frame_now, running=(), stopped=True, busy=False):
    """Reasons the design refuses a write of 1 to ENABLE, in the order of the specification. An empty list
    means the enable is accepted.

    cfg holds the stream's registers, tap_counts the tap count of every coefficient set and running
    (cfg, pending or None) of every other running stream, an armed one with its pending values."""
    reasons = []
    ratio_ok = check_ratio(cfg.L, cfg.M)
    rate_ok = cfg.rate in CPS
    taps = tap_counts[cfg.coef_set]
    taps_ok = 1 <= taps <= MAX_TAPS
    if not ratio_ok:
        reasons.append(REFUSE_RATIO)
    if not rate_ok:
        reasons.append(REFUSE_RATE)
    if cfg.packing not in PACKINGS:
        reasons.append(REFUSE_PACKING)
    if not taps_ok:
        reasons.append(REFUSE_TAPS)
    if ratio_ok and taps_ok and not check_phase(cfg.M, cfg.phase, taps):
        reasons.append(REFUSE_PHASE)

    if rate_ok and ratio_ok:
        cps = CPS[cfg.rate]
        if cfg.L > cfg.M * cps:
            reasons.append(REFUSE_OUTPUT_RATE)
        load = sum((stream_load(other, pending) for other, pending in running), Fraction(0))
        if load + block_rate(cfg.rate, cfg.M) > 1:
            reasons.append(REFUSE_BUDGET)
        if period % (cps * cfg.M):
            reasons.append(REFUSE_PERIOD)
    if cfg.late < LATE_MIN or cfg.early <= cfg.late:
        reasons.append(REFUSE_LIMITS)
    if rate_ok and ratio_ok and cfg.L * (cfg.late - LATE_MIN) < cfg.K * cfg.M * CPS[cfg.rate]:
        reasons.append(REFUSE_DELAY)
    if cfg.ta + D_ALIGN >= period:
        reasons.append(REFUSE_ADVANCE)
    if not 2 <= frame_distance(cfg.arm, frame_now) <= 32767:
        reasons.append(REFUSE_ARM)
    if not stopped or busy:
        reasons.append(REFUSE_NOT_STOPPED)
    return reasons
