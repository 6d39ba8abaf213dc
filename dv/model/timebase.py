# Frame numbering and epochs as the radio side and the packet side see them

from bisect import bisect_right

FRAME_RESET = 0xFFFF


def frame_distance(a, b):
    """a - b as a signed 16-bit frame distance."""
    d = (a - b) & 0xFFFF
    return d - 0x10000 if d & 0x8000 else d


class TimeBase:
    """Pulses in radio cycles with the frame number each one starts."""

    def __init__(self, period):
        self.period = period
        self.pulses = []
        self.frames = []
        self._counter = FRAME_RESET
        self._load = None

    def load(self, frame):
        self._load = frame & 0xFFFF

    def radio_reset(self):
        self._counter = FRAME_RESET
        self._load = None

    def pulse(self, cycle):
        if self.pulses and cycle <= self.pulses[-1]:
            raise ValueError("pulses must be added in order")
        if self._load is not None:
            self._counter = self._load
            self._load = None
        else:
            self._counter = (self._counter + 1) & 0xFFFF
        self.pulses.append(cycle)
        self.frames.append(self._counter)
        return self._counter

    def latest(self, cycle):
        """(frame, epoch) of the latest pulse at or before cycle, or None."""
        k = bisect_right(self.pulses, cycle)
        if k == 0:
            return None
        return self.frames[k - 1], self.pulses[k - 1]

    def epoch(self, frame, cycle):
        """Epoch of frame as predicted at cycle from the latest pulse seen then."""
        seen = self.latest(cycle)
        if seen is None:
            if not self.pulses:
                return None
            seen = self.frames[0], self.pulses[0]
        frame_now, epoch_now = seen
        return epoch_now + frame_distance(frame, frame_now) * self.period

    def pulse_of(self, frame, after):
        """Cycle of the first pulse after cycle `after` that starts frame, or None."""
        for cycle, number in zip(self.pulses, self.frames):
            if cycle > after and number == frame:
                return cycle
        return None
