# Hitless switching: arm checks, engine budget and the rate a message is judged by

from dataclasses import dataclass
from fractions import Fraction

from playout import LATE_MIN
from resampler import CPS, check_phase, check_ratio
from timebase import FRAME_RESET
from timebase import frame_distance as _distance

MAX_TAPS = 48
# a kept boundary is dropped once FRAME_NOW is this far past it
BOUNDARY_DROP_FIRST = 16384
BOUNDARY_DROP_LAST = 32767

# Arm refusal reasons
REFUSE_NOT_RUNNING = "stream not running"
REFUSE_ARMED = "switch already armed"
REFUSE_RATIO = "L or M out of range or not coprime"
REFUSE_RATE = "rate code not listed"
REFUSE_TAPS = "tap count outside 1 to 48"
REFUSE_PHASE = "phase not below M or set and phase over 48 taps"
REFUSE_OUTPUT_RATE = "L above M x cps"
REFUSE_PERIOD = "P not a multiple of cps x M"
REFUSE_DELAY = "late limit too short for K"
REFUSE_DISTANCE = "switch frame not 2 to 32,767 frames ahead"
REFUSE_ARM_FRAME = "switch frame not after the arm frame"
REFUSE_WINDOW = "receive window of frame S open"
REFUSE_BUDGET = "engine budget exceeded"


def frame_distance(x, frame_now):
    """d(x), the distance from FRAME_NOW to frame x as a signed 16-bit number."""
    return _distance(x, frame_now)


# Engine budget
def block_rate(rate, M):
    """Blocks per radio cycle of a stream at rate code `rate` with decimation M."""
    return Fraction(1, CPS[rate] * M)


def largest_rate(cfg, pending):
    """max(r_old, r_new, r_junction) of a stream running cfg with pending armed."""
    old = block_rate(cfg.rate, cfg.M)
    new = block_rate(pending.rate, pending.M)
    junction = Fraction(cfg.L, CPS[cfg.rate] * cfg.M * pending.L)
    return max(old, new, junction)


def stream_load(cfg, pending=None):
    return block_rate(cfg.rate, cfg.M) if pending is None else largest_rate(cfg, pending)


def budget_ok(running):
    """running: (cfg, pending or None) of every running stream. True while the load is one block per cycle
    or less."""
    return sum((stream_load(cfg, pending) for cfg, pending in running), Fraction(0)) <= 1


# Arm checks
def arm_refusals(cfg, pending, tap_counts, period, frame_now, switch_frame, arm_frame_started, epoch,
                 time_view, running_others, armed, running):
    """Reasons the design refuses a write of SWITCH with ARM set, in the order of the specification. An
    empty list means the arm is accepted.

    cfg holds the stream's kept fields, pending the values in PENDING_CFG and PENDING_GAIN, tap_counts the
    tap count of every coefficient set and running_others (cfg, pending or None) of every other running
    stream. epoch is the epoch of FRAME_NOW and time_view the packet side's view of radio time when the
    write is checked. An epoch of None (no pulse seen yet) skips the window check."""
    reasons = []
    if not running:
        reasons.append(REFUSE_NOT_RUNNING)
    if armed:
        reasons.append(REFUSE_ARMED)

    rate_ok = pending.rate in CPS
    ratio_ok = check_ratio(pending.L, pending.M)
    if not ratio_ok:
        reasons.append(REFUSE_RATIO)
    if not rate_ok:
        reasons.append(REFUSE_RATE)
    taps_ok = 1 <= tap_counts[pending.coef_set] <= MAX_TAPS
    if not taps_ok:
        reasons.append(REFUSE_TAPS)
    # the phase is judged only against a valid M and set, so each of those refuses alone
    if ratio_ok and taps_ok and not check_phase(pending.M, pending.phase, tap_counts[pending.coef_set]):
        reasons.append(REFUSE_PHASE)

    # the checks below need a valid cps and M
    if rate_ok and ratio_ok:
        cps = CPS[pending.rate]
        if pending.L > pending.M * cps:
            reasons.append(REFUSE_OUTPUT_RATE)
        if period % (cps * pending.M):
            reasons.append(REFUSE_PERIOD)
        if pending.L * (cfg.late - LATE_MIN) < cfg.K * pending.M * cps:
            reasons.append(REFUSE_DELAY)

    ahead = frame_distance(switch_frame, frame_now)
    if not 2 <= ahead <= 32767:
        reasons.append(REFUSE_DISTANCE)
    if not arm_frame_started and ahead <= frame_distance(cfg.arm, frame_now):
        reasons.append(REFUSE_ARM_FRAME)
    if epoch is not None and time_view >= epoch + ahead * period + cfg.ta - cfg.early:
        reasons.append(REFUSE_WINDOW)

    if rate_ok and ratio_ok:
        others = [stream_load(other, other_pending) for other, other_pending in running_others]
        if sum(others, Fraction(0)) + largest_rate(cfg, pending) > 1:
            reasons.append(REFUSE_BUDGET)
    return reasons


# Radio side take
# the sample FIFO is refilled across the clock crossing in two or three radio cycles
CROSSING_LEAST = 2
LANDING_CYCLES = 16


def earliest_take(first_strobe, written, M):
    """Earliest take of a switch whose flagged word was written into the sample FIFO at radio cycle `written`,
    with M of the new configuration. The flagged sample is offered at the read side after the crossing, the
    block is granted M + 1 cycles after that at the soonest and lands 16 cycles after its grant. With no
    write given the inputs are taken to be in the FIFO well ahead of frame S."""
    if written is None:
        return first_strobe
    return max(first_strobe, written + CROSSING_LEAST + M + 1 + LANDING_CYCLES)


# Packet side
def boundary_dropped(boundary, frame_now):
    """True when FRAME_NOW has gone far enough past a kept boundary for the stream to drop it."""
    return BOUNDARY_DROP_FIRST <= (frame_now - boundary) & 0xFFFF <= BOUNDARY_DROP_LAST


def message_rate(frame, frame_now, rate, armed=None, boundaries=()):
    """Rate code a running stream judges a message of `frame` by.

    rate is the rate in CFG, armed (S, pending rate) of an armed switch or None, and boundaries
    (B, rate before B) of each kept boundary."""
    ahead = frame_distance(frame, frame_now)
    if armed is not None and ahead >= frame_distance(armed[0], frame_now):
        return armed[1]
    later = [(frame_distance(boundary, frame_now), before) for boundary, before in boundaries
             if ahead < frame_distance(boundary, frame_now)]
    if later:
        return min(later)[1]
    return rate


@dataclass
class Switch:
    """One accepted arm and what became of it. Times are radio cycles."""
    frame: int
    pending: object
    arm_time: int
    before: object
    after: object
    take_time: int = None
    cancel_time: int = None
    # pulse at which FRAME_NOW first lies 16,384 to 32,767 frames past the kept boundary
    drop_time: int = None

    def armed_at(self, t):
        return (self.arm_time <= t and (self.take_time is None or t < self.take_time)
                and (self.cancel_time is None or t < self.cancel_time))

    def taken_by(self, t):
        return self.take_time is not None and self.take_time <= t


class SwitchHistory:
    """The accepted arms of one enable of a stream, in order, and the rate its packet side judges by."""

    def __init__(self, cfg, switches, timebase):
        self.cfg = cfg
        self.switches = list(switches)
        self.timebase = timebase

    def armed_at(self, t):
        return next((sw for sw in self.switches if sw.armed_at(t)), None)

    def config_at(self, t):
        """CFG and GAIN at cycle t, from before the arm or of the latest taken switch."""
        taken = [sw for sw in self.switches if sw.taken_by(t)]
        return taken[-1].after if taken else self.cfg

    def kept_at(self, t):
        taken = [sw for sw in self.switches if sw.taken_by(t)]
        return [sw for sw in taken[-2:] if sw.drop_time is None or t < sw.drop_time]

    def rate_of(self, frame, t):
        seen = self.timebase.latest(t)
        frame_now = FRAME_RESET if seen is None else seen[0]
        armed = self.armed_at(t)
        return message_rate(frame, frame_now, self.config_at(t).rate,
                            None if armed is None else (armed.frame, armed.pending.rate),
                            [(sw.frame, sw.before.rate) for sw in self.kept_at(t)])
