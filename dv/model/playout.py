# Arrival classes, sequence window and playout of one stream

from bisect import bisect_right
from dataclasses import dataclass, replace

from resampler import CPS, D_ALIGN, GAIN_UNITY, output_offset, prefix_delay
from timebase import frame_distance

GATE_GUARD = 128
LATE_MIN = 2048
WINDOW = 64
ANCHOR_BACK = 27
ZERO_RUN_MAX = 1024
ZERO_RUN_LOOKBACK = 48

CLASS_ON_TIME = 0
CLASS_EARLY = 1
CLASS_LATE = 2
CLASS_DUPLICATE = 3
CLASS_OUTSIDE = 4
CLASS_DISABLED = 5
CLASS_MISPLACED = 6

# Arrivals are classed within this many cycles of their last beat.
CLASS_DELAY = 256
# Leads closer than this to a limit may be judged either way.
LEAD_MARGIN = 64
# A stop completes within a few microseconds.
STOP_TIME = 4096


@dataclass
class StreamConfig:
    rate: int = 0
    packing: int = 0
    L: int = 1
    M: int = 1
    coef_set: int = 0
    K: int = 0
    early: int = 49152
    late: int = 12288
    ta: int = 0
    arm: int = 2
    gain: int = GAIN_UNITY
    phase: int = 0

    @property
    def cps(self):
        return CPS[self.rate]

    def n_in(self, period):
        return period // self.cps

    def n_out(self, period):
        return self.n_in(period) * self.L // self.M

    def cfg_word(self):
        return (self.rate | self.packing << 2 | self.L << 4 | self.M << 8 | self.coef_set << 12
                | self.K << 16 | self.phase << 24)

    def pending(self):
        """The switchable fields as a PendingConfig."""
        return PendingConfig(self.rate, self.L, self.M, self.coef_set, self.gain, self.phase)


@dataclass
class PendingConfig:
    rate: int = 0
    L: int = 1
    M: int = 1
    coef_set: int = 0
    gain: int = GAIN_UNITY
    phase: int = 0

    @property
    def cps(self):
        return CPS[self.rate]

    def applied_to(self, cfg):
        """cfg with this rate, ratio, coefficient set, phase and gain, and its own packing, K, limits, TA and arm."""
        return replace(cfg, rate=self.rate, L=self.L, M=self.M, coef_set=self.coef_set, gain=self.gain,
                       phase=self.phase)


@dataclass
class Message:
    stream: int
    seq: int
    frame: int
    index: int
    count: int
    samples: list
    arrival: int
    port: int = 0
    position: int = None
    # what the buffer read gives back (ecc.CellRead), where an injection hit the message
    ecc: object = None


class FrameLayout:
    """Configuration, first input position and first output of every frame, counted from the arm frame.

    A segment runs from a switch frame (or the arm frame) up to the next switch frame. Positions and outputs
    before the arm frame continue the first segment backwards."""

    def __init__(self, cfg, period, switches=()):
        self.period = period
        self.firsts = [0]
        self.configs = [cfg]
        self.inputs = [0]
        self.outputs = [0]
        for rel, after in switches:
            before = self.configs[-1]
            frames = rel - self.firsts[-1]
            if frames <= 0:
                raise ValueError("switch frames must follow the arm frame and each other")
            self.inputs.append(self.inputs[-1] + frames * before.n_in(period))
            self.outputs.append(self.outputs[-1] + frames * before.n_out(period))
            self.firsts.append(rel)
            self.configs.append(after)

    def segment(self, rel):
        return max(0, bisect_right(self.firsts, rel) - 1)

    def config(self, rel):
        return self.configs[self.segment(rel)]

    def frame_start(self, rel):
        """Position of sample 0 of frame rel."""
        s = self.segment(rel)
        return self.inputs[s] + (rel - self.firsts[s]) * self.configs[s].n_in(self.period)

    def output_start(self, rel):
        """n(f), the outputs of the frames before frame rel."""
        s = self.segment(rel)
        return self.outputs[s] + (rel - self.firsts[s]) * self.configs[s].n_out(self.period)

    def locate(self, position):
        """(frame rel, sample index) of an input position."""
        s = max(0, bisect_right(self.inputs, position) - 1)
        frames, index = divmod(position - self.inputs[s], self.configs[s].n_in(self.period))
        return self.firsts[s] + frames, index

    def locate_output(self, n):
        """(frame rel, output sample k) of the output n samples after output 0 of the arm frame."""
        s = max(0, bisect_right(self.outputs, n) - 1)
        frames, k = divmod(n - self.outputs[s], self.configs[s].n_out(self.period))
        return self.firsts[s] + frames, k

    def first_use(self, position):
        """Index into z of the first output whose newest input is at or after the position.

        The last inputs of a segment can be first read by the next segment's blocks, which keep the input
        history, so the search runs on past the segment that holds the position."""
        s = max(0, bisect_right(self.inputs, position) - 1)
        for t in range(s, len(self.configs)):
            cfg = self.configs[t]
            m = max(0, -(-((position - self.inputs[t]) * cfg.L + prefix_delay(cfg.L, cfg.M)) // cfg.M))
            if t + 1 == len(self.configs) or self.outputs[t] + m < self.outputs[t + 1]:
                return self.outputs[t] + m

    def last_input(self, total):
        """Inputs that z[0] to z[total - 1] can read, counted from position 0."""
        most = 0
        for t, cfg in enumerate(self.configs):
            if self.outputs[t] >= total and t:
                break
            most = max(most, self.inputs[t] + ((total - self.outputs[t]) * cfg.M) // cfg.L + 1)
        return most

    def segments(self, total):
        """(flag position, first output, outputs, config) of every segment that reaches into z[0:total]."""
        out = []
        for t, cfg in enumerate(self.configs):
            first = self.outputs[t]
            if first >= total and t:
                break
            end = self.outputs[t + 1] if t + 1 < len(self.configs) else total
            out.append((self.inputs[t], first, min(end, total) - first, cfg))
        return out


class StreamState:
    """Window and playout of one running stream, advanced in radio time."""

    def __init__(self, cfg, timebase, enable_time, lagging=False, history=None):
        self.cfg = cfg
        # switches of this enable, with the rate each message is judged by
        self.history = history
        switches = [] if history is None else [(frame_distance(sw.frame, cfg.arm), sw.after)
                                                for sw in history.switches]
        self.layout = FrameLayout(cfg, timebase.period, switches)
        self.lagging = lagging
        self.timebase = timebase
        self.enable_time = enable_time
        self.stop_time = None
        self.n_in = cfg.n_in(timebase.period)
        self.anchored = False
        self.head = 0
        self.slots = {}
        self.cursor = 0
        self.time = enable_time
        self.released = []
        self.discarded = []
        self.zero_runs = []
        self.classes = []
        self.warnings = []
        self._base = None
        self._arm_index = None
        self.n_out = self.n_in * cfg.L // cfg.M
        self.discard_times = []

    # Position arithmetic
    def _arm_epoch(self, cycle):
        return self.timebase.epoch(self.cfg.arm, cycle)

    def position(self, frame, index):
        return self.layout.frame_start(frame_distance(frame, self.cfg.arm)) + index

    def air(self, position, cycle):
        rel, index = self.layout.locate(position)
        if self.layout.segment(rel) == 0:
            return self._arm_epoch(cycle) + position * self.cfg.cps + self.cfg.ta
        cps = self.layout.config(rel).cps
        return self._arm_epoch(cycle) + rel * self.timebase.period + index * cps + self.cfg.ta

    def gate(self, position):
        return self.air(position, self.time) - self.cfg.late + GATE_GUARD

    def last_gated(self, t):
        base = self.gate(0)
        rel = (t - base) // self.timebase.period
        if self.layout.segment(rel) == 0:
            return (t - base) // self.cfg.cps
        index = (t - base - rel * self.timebase.period) // self.layout.config(rel).cps
        return self.layout.frame_start(rel) + index

    # Decision time. A decision is made no earlier than the gate of its cursor and, as long as the stream
    # has sent no last-guard zero, before the strobe of the first output that needs the cursor's sample.
    def _frame_pulse(self, rel):
        pulses = self.timebase.pulses
        if self._arm_index is None:
            arm = self.timebase.pulse_of(self.cfg.arm, self.enable_time)
            if arm is None:
                return self._arm_epoch(self.time) + rel * self.timebase.period
            self._arm_index = pulses.index(arm)
        k = self._arm_index + rel
        if k < len(pulses):
            return pulses[k]
        return pulses[-1] + (k - len(pulses) + 1) * self.timebase.period

    def need(self, position):
        """Strobe cycle of the first output to use input position X. Within one configuration that is y[j],
        j = max(K, ceil((X L + D) / M)), and across a switch the first output of z whose newest input is X
        or later."""
        j = max(self.cfg.K, self.layout.first_use(position))
        rel, k = self.layout.locate_output(j - self.cfg.K)
        cfg = self.layout.config(rel)
        return self._frame_pulse(rel) + cfg.ta + D_ALIGN + output_offset(k, cfg.L, cfg.M, cfg.cps)

    def latest_decision(self, position):
        return max(self.gate(position), self.need(position) - 1)

    def last_needed(self, t):
        """Last position that must be decided by cycle t."""
        low, high = -1, max(0, self.cursor)
        while self.latest_decision(high) <= t:
            low, high = high, 2 * high + self.n_in
        while high - low > 1:
            middle = (low + high) // 2
            if self.latest_decision(middle) <= t:
                low = middle
            else:
                high = middle
        return low

    # Playout
    def _lowest(self):
        if not self.slots:
            return None
        seq = min(self.slots, key=lambda s: (s - self.head) & 0xFF)
        return self.slots[seq]

    def _remove(self, message):
        del self.slots[message.seq]
        self.head = (message.seq + 1) & 0xFF
        if not self.slots:
            self.anchored = False

    def advance(self, t):
        if self.stop_time is not None:
            t = min(t, self.stop_time)
        while True:
            earliest = self.gate(self.cursor)
            latest = self.latest_decision(self.cursor)
            decided = latest if self.lagging else earliest
            if decided > t:
                break
            message = self._lowest()
            frame_end = self.layout.frame_start(self.layout.locate(self.cursor)[0] + 1)
            if message is not None and message.position == self.cursor:
                self._remove(message)
                self.released.append((decided, message))
                self.cursor += message.count
            elif message is not None and message.position < self.cursor:
                self._remove(message)
                self.discarded.append((decided, message))
                self.discard_times.append((earliest, latest))
            else:
                # the lagging run makes each zero run as short as the rule allows
                covered = self.last_gated(decided - ZERO_RUN_LOOKBACK) if self.lagging else self.last_gated(t)
                covered = max(covered, self.cursor)
                end = min(frame_end, covered + 1, self.cursor + ZERO_RUN_MAX)
                if message is not None:
                    end = min(end, message.position)
                self.zero_runs.append((self.cursor, end - self.cursor))
                self.cursor = end
        self.time = max(self.time, t)

    def stop(self, t):
        self.advance(t)
        for seq in sorted(self.slots, key=lambda s: (s - self.head) & 0xFF):
            self.discarded.append((t, self.slots[seq]))
            self.discard_times.append((t, t + STOP_TIME))
        self.slots.clear()
        self.anchored = False
        self.stop_time = t

    # Arrivals
    def _lead(self, message, cps):
        air = self.timebase.epoch(message.frame, message.arrival) + message.index * cps + self.cfg.ta
        return air - message.arrival

    def rate_of(self, frame, t):
        """Rate code of a message of `frame` classed at cycle t."""
        if self.history is None:
            return self.cfg.rate
        return self.history.rate_of(frame, t)

    def _judge_time(self, message):
        if self.stop_time is not None and message.arrival >= self.stop_time:
            return CLASS_DISABLED
        if message.arrival < self.enable_time:
            return CLASS_DISABLED
        rate = self.rate_of(message.frame, message.arrival)
        if self.history is not None:
            # the switch registers reach the packet side a little after the arm write or the take
            near = {self.rate_of(message.frame, t) for t in (message.arrival - LEAD_MARGIN,
                                                              message.arrival + 2 * LEAD_MARGIN)}
            verdicts = {self._judge_rate(message, other, warn=False) for other in near | {rate}}
            if len(verdicts) > 1:
                self.warnings.append(f"seq {message.seq}: class depends on when the switch registers change")
        return self._judge_rate(message, rate)

    def _judge_rate(self, message, rate, warn=True):
        cps = CPS[rate]
        if message.index + message.count > self.timebase.period // cps:
            return CLASS_MISPLACED
        lead = self._lead(message, cps)
        for limit in (self.cfg.early, self.cfg.late):
            if warn and abs(lead - limit) < LEAD_MARGIN:
                self.warnings.append(f"seq {message.seq}: lead {lead} is near the limit {limit}")
        if lead > self.cfg.early:
            return CLASS_EARLY
        if lead < self.cfg.late:
            return CLASS_LATE
        return None

    def _judge_window(self, message):
        if not self.anchored:
            self.anchored = True
            self.head = (message.seq - ANCHOR_BACK) & 0xFF
        elif (message.seq - self.head) & 0xFF >= WINDOW:
            return CLASS_OUTSIDE
        elif message.seq in self.slots:
            return CLASS_DUPLICATE
        message.position = self.position(message.frame, message.index)
        self.slots[message.seq] = message
        return CLASS_ON_TIME

    def arrive(self, message):
        verdict = self._judge_time(message)
        self.advance(message.arrival)
        if verdict is None:
            verdict = self._judge_window(message)
        self.classes.append((message.arrival, verdict, message))
        return verdict

    # Results
    def ecc_reads(self, t):
        """Released messages whose cells are certainly read by cycle t, and those that may have been.

        A message is read between its release and the strobe that first needs its last sample. Once a stop
        has reached the stream, a message that had not finished by then may have been read in part."""
        certain, possible = [], []
        for decided, message in self.released:
            if decided > t:
                continue
            last = self.need(message.position + message.count - 1)
            if last <= t and (self.stop_time is None or last <= self.stop_time):
                certain.append((decided, last, message))
            else:
                possible.append((decided, last, message))
        return certain, possible

    def input_samples(self, positions):
        x_i = [0] * positions
        x_q = [0] * positions
        for _, message in self.released:
            for k, (i, q) in enumerate(message.samples):
                p = message.position + k
                if 0 <= p < positions:
                    x_i[p] = i
                    x_q[p] = q
        return x_i, x_q

    def zero_count(self, t, latest=False):
        """Zero-filled samples decided by t: those whose gate has passed, or with latest, those that must be."""
        limit = self.last_needed(t) if latest else self.last_gated(t)
        total = 0
        for start, count in self.zero_runs:
            total += max(0, min(count, limit - start + 1))
        return total
