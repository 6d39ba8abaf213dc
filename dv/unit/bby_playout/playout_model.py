"""Gate, cursor and reorder models for the playout unit test."""

ZERO_FILL_GUARD = 128
ZERO_RUN_MAX = 1024
TIME_MASK = (1 << 40) - 1

DECIDE_NONE = 0
DECIDE_RELEASE = 1
DECIDE_ZERO = 2
DECIDE_DISCARD = 3

RATE_SHIFT = {0: 2, 1: 3, 2: 4}


class Field:
    """Packed struct layout, fields listed most significant first."""

    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
        return word

    def unpack(self, word):
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


CHAIN = Field(("head", 13), ("tail", 13), ("length", 10))
BODY = Field(("frame", 16), ("index", 24), ("count", 13), ("packing", 2), ("chain", CHAIN.width))
DECIDE_REQ = Field(("stream", 3), ("frame", 16), ("index", 24), ("ready_count", 24), ("stopping", 1))
DECIDE_RSP = Field(("stream", 3), ("outcome", 2), ("zero_count", 24), ("body", BODY.width), ("empty", 1))
RUN_CMD = Field(("kind", 1), ("sof", 1), ("switch", 1), ("count", 13), ("packing", 2),
                ("chain", CHAIN.width))
STREAM_CFG = Field(("rate", 2), ("packing", 2), ("interp", 4), ("decim", 4), ("coef_set", 3), ("phase", 3),
                   ("delay_drop", 6), ("early", 24), ("late", 24), ("ta", 24), ("arm", 16), ("gain", 18))
EPOCH = Field(("frame", 16), ("epoch", 40), ("period", 24))
SWITCH_CFG = Field(("rate", 2), ("interp", 4), ("decim", 4), ("coef_set", 3), ("phase", 3), ("gain", 18))


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class StreamTiming:
    """Air time and gate of a stream from one fixed frame period, with an optional armed switch
    that gives frame S and every later frame its own rate."""

    def __init__(self, rate, late, ta, period, epoch0, frame0):
        self.shift = RATE_SHIFT[rate]
        self.late = late
        self.ta = ta
        self.period = period
        self.epoch0 = epoch0
        self.frame0 = frame0
        self.switch_frame = None
        self.switch_shift = None

    def arm(self, frame, rate):
        self.switch_frame = frame & 0xFFFF
        self.switch_shift = RATE_SHIFT[rate]

    def take(self):
        self.shift = self.switch_shift
        self.switch_frame = None

    def shift_of(self, frame):
        if self.switch_frame is not None and signed(frame - self.switch_frame, 16) >= 0:
            return self.switch_shift
        return self.shift

    def n_in(self, frame):
        return self.period >> self.shift_of(frame)

    def epoch(self, frame):
        return self.epoch0 + signed(frame - self.frame0, 16) * self.period

    def gate(self, frame, index):
        air = self.epoch(frame) + (index << self.shift_of(frame)) + self.ta
        return air - self.late + ZERO_FILL_GUARD

    def ready_count(self, frame, index, now):
        """Positions from (frame, index) whose gate has passed at time now, 0 if none."""
        distance = now - self.gate(frame, index)
        if distance < 0:
            return 0
        return min((distance >> self.shift_of(frame)) + 1, self.n_in(frame) - index, ZERO_RUN_MAX)


class Message:
    def __init__(self, seq, frame, index, count, packing, chain):
        self.seq = seq
        self.frame = frame
        self.index = index
        self.count = count
        self.packing = packing
        self.chain = chain

    def body(self):
        return BODY.pack(frame=self.frame, index=self.index, count=self.count,
                         packing=self.packing, chain=CHAIN.pack(**self.chain))


class ReorderModel:
    """Stored messages of one stream in sequence order, answering decides."""

    def __init__(self):
        self.messages = []

    def insert(self, message):
        self.messages.append(message)
        self.messages.sort(key=lambda m: m.seq)

    def decide(self, frame, index, ready_count, stopping):
        if not self.messages:
            if stopping:
                return DECIDE_NONE, 0, None
            return DECIDE_ZERO, ready_count, None
        head = self.messages[0]
        if stopping:
            self.messages.pop(0)
            return DECIDE_DISCARD, 0, head
        distance = signed(head.frame - frame, 16)
        if distance == 0 and head.index == index:
            self.messages.pop(0)
            return DECIDE_RELEASE, 0, head
        if distance < 0 or (distance == 0 and head.index < index):
            self.messages.pop(0)
            return DECIDE_DISCARD, 0, head
        if distance == 0:
            return DECIDE_ZERO, min(ready_count, head.index - index), None
        return DECIDE_ZERO, ready_count, None
