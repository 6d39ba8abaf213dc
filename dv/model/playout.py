# Arrival classes, sequence window and playout of one stream

from dataclasses import dataclass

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

    @property
    def cps(self):
        return CPS[self.rate]

    def n_in(self, period):
        return period // self.cps

    def n_out(self, period):
        return self.n_in(period) * self.L // self.M

    def cfg_word(self):
        return (self.rate | self.packing << 2 | self.L << 4 | self.M << 8 | self.coef_set << 12
                | self.K << 16)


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


class StreamState:
    """Window and playout of one running stream, advanced in radio time."""

    def __init__(self, cfg, timebase, enable_time, lagging=False):
        self.cfg = cfg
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
        return frame_distance(frame, self.cfg.arm) * self.n_in + index

    def air(self, position, cycle):
        return self._arm_epoch(cycle) + position * self.cfg.cps + self.cfg.ta

    def gate(self, position):
        return self.air(position, self.time) - self.cfg.late + GATE_GUARD

    def last_gated(self, t):
        base = self.gate(0)
        return (t - base) // self.cfg.cps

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
        """Strobe cycle of output y[j], j = max(K, ceil((X L + D) / M)), the first to use input position X."""
        cfg = self.cfg
        j = max(cfg.K, -(-(position * cfg.L + prefix_delay(cfg.L, cfg.M)) // cfg.M))
        rel, k = divmod(j - cfg.K, self.n_out)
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
            frame_end = (self.cursor // self.n_in + 1) * self.n_in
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
    def _lead(self, message):
        air = (self.timebase.epoch(message.frame, message.arrival) + message.index * self.cfg.cps
               + self.cfg.ta)
        return air - message.arrival

    def _judge_time(self, message):
        if self.stop_time is not None and message.arrival >= self.stop_time:
            return CLASS_DISABLED
        if message.arrival < self.enable_time:
            return CLASS_DISABLED
        if message.index + message.count > self.n_in:
            return CLASS_MISPLACED
        lead = self._lead(message)
        for limit in (self.cfg.early, self.cfg.late):
            if abs(lead - limit) < LEAD_MARGIN:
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
