"""Sequence windows and playout decisions of every stream, from the interface specification."""
from bby_types import (DECIDE_DISCARD, DECIDE_NONE, DECIDE_RELEASE, DECIDE_ZERO,
                       VERDICT_DUPLICATE, VERDICT_INSERTED, VERDICT_OUTSIDE)

SEQ_MOD = 256
SLOTS = 64
ANCHOR_BEHIND = 27


class StreamWindow:
    def __init__(self):
        self.head = 0
        self.anchored = False
        self.stored = {}  # seq -> body

    def insert(self, seq, body):
        if not self.anchored:
            self.anchored = True
            self.head = (seq - ANCHOR_BEHIND) % SEQ_MOD
        if (seq - self.head) % SEQ_MOD >= SLOTS:
            return VERDICT_OUTSIDE
        if any(s % SLOTS == seq % SLOTS for s in self.stored):
            return VERDICT_DUPLICATE
        self.stored[seq] = body
        return VERDICT_INSERTED

    def decide(self, frame, index, ready_count, stopping):
        """Return (outcome, zero_count, body) and update the window."""
        if not self.stored:
            if stopping:
                return DECIDE_NONE, None, None, True
            return DECIDE_ZERO, ready_count, None, True
        seq = min(self.stored, key=lambda s: (s - self.head) % SEQ_MOD)
        body = self.stored[seq]
        distance = (body["frame"] - frame) % 65536
        if distance >= 32768:
            distance -= 65536
        if stopping or distance < 0 or (distance == 0 and body["index"] < index):
            outcome = DECIDE_DISCARD
        elif distance == 0 and body["index"] == index:
            outcome = DECIDE_RELEASE
        else:
            gap = body["index"] - index if distance == 0 else None
            zero = ready_count if gap is None else min(ready_count, gap)
            return DECIDE_ZERO, zero, None, False
        del self.stored[seq]
        self.head = (seq + 1) % SEQ_MOD
        if not self.stored:
            self.anchored = False
        return outcome, None, body, not self.stored


class ReorderModel:
    def __init__(self, streams=8):
        self.windows = [StreamWindow() for _ in range(streams)]

    def insert(self, stream, seq, body):
        return self.windows[stream].insert(seq, body)

    def decide(self, stream, frame, index, ready_count, stopping):
        return self.windows[stream].decide(frame, index, ready_count, stopping)
