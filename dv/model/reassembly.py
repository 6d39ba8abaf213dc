# Reassembly table: fragments in, whole messages and per-stream reassembly events out

from dataclasses import dataclass, field

import ecc
from ecpri import sample_bytes, unpack_samples

TABLE_ENTRIES = 16
STALE_DISTANCE = 64
STALE_LAST = 128
TIMEOUT_RESET = 49152
TIMEOUT_MIN = 1024
TIMEOUT_MAX = (1 << 24) - 1
# An entry is dropped within this many cycles after its timeout has passed.
TIMEOUT_SLACK = 64
# Two arrivals on different ports this close (4 packet cycles, rounded up in radio cycles) may be taken in
# either order.
ORDER_MARGIN = 4
# A fragment that ends up to 32 packet cycles before a stop may be dropped or taken.
STOP_MARGIN = 27
# A dropped entry is freed over a few cycles. The model takes its place as busy for this long, and warns where
# a full table may have had to pass over such a place.
FREE_CYCLES = 64

REASSEMBLED = "reassembled"
FRAGMENT_DROPPED = "fragment dropped"
ENTRY_DROPPED = "entry dropped"

# Why a fragment or an entry was dropped
NOT_RUNNING = "not running"
STALE = "stale"
DUPLICATE = "duplicate"
MALFORMED = "malformed"
LENGTH = "length"
TABLE_FULL = "table full"
BEHIND = "behind the newest"
STOPPED = "stop"
TIMEOUT = "timeout"

# Counter numbers of a stream
CNT_REASSEMBLED = 13
CNT_FRAGMENTS_DROPPED = 14
CNT_ENTRIES_DROPPED = 15
COUNTER_OF = {REASSEMBLED: 0, FRAGMENT_DROPPED: 1, ENTRY_DROPPED: 2}


def newer(seq, newest):
    """True when seq is newer than newest: (seq - newest) mod 256 lies in 1 to 127."""
    return 1 <= (seq - newest) & 0xFF <= 127


def behind(seq, newest):
    """d = (newest - seq) mod 256."""
    return (newest - seq) & 0xFF


@dataclass
class Fragment:
    """One accepted fragment as the parser hands it on."""
    stream: int
    seq: int
    subseq: int
    last: bool
    body: bytes
    arrival: int
    port: int
    # section header fields, for subsequence 0 only
    frame: int = None
    index: int = None
    count: int = None
    packing: int = None
    # ECC_INJECT bound to the fragment's frame, if any
    injection: object = None


@dataclass
class ReasmEvent:
    """One count of a stream's reassembly counters, made between cycles earliest and latest."""
    stream: int
    kind: str
    reason: str
    earliest: int
    latest: int
    seq: int
    fragments: int = 1


@dataclass
class Entry:
    stream: int
    seq: int
    created: int
    fragments: dict = field(default_factory=dict)
    last: int = None

    @property
    def head(self):
        return self.fragments.get(0)

    def complete(self):
        return self.last is not None and all(k in self.fragments for k in range(self.last + 1))

    def body(self):
        return b"".join(self.fragments[k].body for k in range(self.last + 1))


@dataclass
class Joined:
    """A complete entry that passed the length check, as the message it becomes."""
    stream: int
    seq: int
    frame: int
    index: int
    count: int
    packing: int
    samples: list
    arrival: int
    port: int
    fragments: list
    # what the buffer read gives back, where an injection hit one of its fragments
    ecc: object = None


def read_fragments(packing, count, fragments):
    """Stores each fragment's sample bytes from byte 0 of a cell of its own, applies any injection bound to a
    fragment, and decodes every word of every cell on read. Returns an ecc.CellRead for the whole message.

    Cells are numbered in message order across the fragments, so the lowest-numbered event is the one logged.
    """
    read = bytearray()
    poisoned = set()
    events = []
    number = 0
    for fragment in fragments:
        for local, cell in enumerate(ecc.cells_of(fragment.body)):
            words = [ecc.encode(ecc.word_data(cell, w)) for w in range(ecc.CELL_WORDS)]
            if fragment.injection is not None and fragment.injection.cell == local:
                words[fragment.injection.word] ^= fragment.injection.mask()
            used = min(ecc.CELL_BYTES, len(fragment.body) - ecc.CELL_BYTES * local)
            base = len(read)
            for w, code in enumerate(words):
                data, outcome, found = ecc.decode(code)
                if outcome != ecc.NO_ERROR:
                    events.append(ecc.WordEvent(number, w, outcome, found))
                if outcome == ecc.UNCORRECTABLE:
                    first = ecc.WORD_BYTES * w
                    poisoned.update(base + b for b in range(first, min(first + ecc.WORD_BYTES, used)))
            cell_bytes = b"".join(ecc.word_bytes(ecc.decode(code)[0]) for code in words)
            read += cell_bytes[:used]
            number += 1
    samples, _ = unpack_samples(packing, bytes(read), count)
    zeroed_at = []
    for k, ((first, last), shift) in enumerate(ecc.sample_byte_spans(packing, count)):
        hit = any(b in poisoned for b in range(first, last + 1)) or (shift is not None and shift in poisoned)
        if hit:
            samples[k] = (0, 0)
            zeroed_at.append(k)
    return ecc.CellRead(samples, events, zeroed_at)


class Reassembler:
    """The reassembly table and each stream's newest sequence number, fed in arrival order.

    Feed it with take() for every accepted fragment, seen() for every accepted unfragmented message, stop()
    for every stop, and expire() to move time on. It collects every counter event in `events`, every message
    it completes in `joined` and every order or timing it cannot decide in `warnings`."""

    def __init__(self, timeouts=None):
        # (cycle of the write, value) of REASSEMBLY_TIMEOUT, in time order
        self.timeouts = sorted(timeouts or [])
        self.entries = []
        self.freeing = []
        self.newest = {}
        self.events = []
        self.joined = []
        self.warnings = []
        self.time = None

    def fork(self):
        """A copy of the table and the newest sequence numbers, with no events yet, to try an order on."""
        copy = Reassembler(self.timeouts)
        copy.entries = [Entry(e.stream, e.seq, e.created, dict(e.fragments), e.last) for e in self.entries]
        copy.freeing = list(self.freeing)
        copy.newest = dict(self.newest)
        copy.time = self.time
        return copy

    # Time
    def timeout_at(self, t):
        value = TIMEOUT_RESET
        for cycle, written in self.timeouts:
            if cycle < t:
                value = written
        return value

    def expiry(self, entry):
        """First cycle at which the entry is older than the timeout in force."""
        candidates = [(entry.created, self.timeout_at(entry.created + 1))]
        candidates += [(cycle + 1, value) for cycle, value in self.timeouts if cycle >= entry.created]
        best = None
        for start, value in candidates:
            t = max(start, entry.created + value + 1)
            if self.timeout_at(t) == value and (best is None or t < best):
                best = t
        return best

    def expire(self, t):
        """Drops every entry whose timeout passed before cycle t."""
        for entry in sorted(self.entries, key=lambda e: e.created):
            due = self.expiry(entry)
            if due is not None and due <= t:
                self._drop_entry(entry, TIMEOUT, due, due + TIMEOUT_SLACK)
        self.time = t

    def _near_expiry(self, entry, t):
        due = self.expiry(entry)
        return due is not None and due <= t <= due + TIMEOUT_SLACK

    # Events
    def _count(self, stream, kind, reason, t, latest, seq, fragments=1):
        self.events.append(ReasmEvent(stream, kind, reason, t, latest, seq, fragments))

    def _drop_entry(self, entry, reason, t, latest=None, extra=0):
        self.entries.remove(entry)
        self.freeing.append(t)
        self._count(entry.stream, ENTRY_DROPPED, reason, t, t if latest is None else latest, entry.seq,
                    len(entry.fragments) + extra)

    def _drop_fragment(self, fragment, reason):
        self._count(fragment.stream, FRAGMENT_DROPPED, reason, fragment.arrival, fragment.arrival, fragment.seq)

    # Newest sequence number
    def _see(self, stream, seq, t):
        newest = self.newest.get(stream)
        if newest is not None and not newer(seq, newest):
            return
        self.newest[stream] = seq
        for entry in [e for e in self.entries if e.stream == stream]:
            if behind(entry.seq, seq) >= STALE_DISTANCE:
                self._drop_entry(entry, BEHIND, t)

    def seen(self, stream, seq, t, running):
        """An accepted unfragmented message of the stream at cycle t."""
        self.expire(t)
        if running:
            self._see(stream, seq, t)

    def stop(self, stream, t, finish=None):
        """A stop of the stream at cycle t, finished by cycle finish: every entry of it goes and the newest
        sequence number is forgotten."""
        self.expire(t)
        for entry in sorted([e for e in self.entries if e.stream == stream], key=lambda e: e.created):
            self._drop_entry(entry, STOPPED, t, t if finish is None else finish)
        self.newest.pop(stream, None)

    # Fragments
    def take(self, fragment, running):
        """One accepted fragment. running says whether its stream was running at its arrival. Returns the
        Joined message where the fragment completes an entry that passes the length check, else None."""
        t = fragment.arrival
        s, q, k = fragment.stream, fragment.seq, fragment.subseq
        if any(e.stream == s and e.seq == q and self._near_expiry(e, t) for e in self.entries):
            self.warnings.append(f"stream {s} seq {q} subsequence {k} at {t}: arrives while its entry times out")
        self.expire(t)
        if not running:
            self._drop_fragment(fragment, NOT_RUNNING)
            return None
        newest = self.newest.get(s)
        if newest is not None and STALE_DISTANCE <= behind(q, newest) <= STALE_LAST:
            self._drop_fragment(fragment, STALE)
            return None
        # the rules see the table as it stood before the fragment, so the entries its own sequence number
        # leaves behind do not make room for it
        full = len(self.entries) >= TABLE_ENTRIES
        busy = [when for when in self.freeing if t - when < FREE_CYCLES]
        self._see(s, q, t)

        entry = next((e for e in self.entries if e.stream == s and e.seq == q), None)
        if entry is not None and k in entry.fragments:
            self._drop_fragment(fragment, DUPLICATE)
            return None
        if entry is not None:
            above = any(held > k for held in entry.fragments)
            if ((fragment.last and entry.last is not None) or (fragment.last and above)
                    or (entry.last is not None and entry.last < k)):
                self._drop_entry(entry, MALFORMED, t, extra=1)
                return None
            entry.fragments[k] = fragment
            if fragment.last:
                entry.last = k
            if entry.complete():
                return self._finish(entry, fragment)
            return None

        if full and busy:
            self.warnings.append(f"stream {s} seq {q} at {t}: the table is full while a place may still be "
                                 f"freeing an entry, so which entry goes, if any, is not known")
        if full and self.entries:
            oldest = min(self.entries, key=lambda e: e.created)
            self._drop_entry(oldest, TABLE_FULL, t)
        entry = Entry(s, q, t)
        entry.fragments[k] = fragment
        if fragment.last:
            entry.last = k
        self.entries.append(entry)

    def _finish(self, entry, completing):
        t = completing.arrival
        head = entry.head
        body = entry.body()
        self.entries.remove(entry)
        if len(body) != sample_bytes(head.packing, head.count):
            self.freeing.append(t)
            self._count(entry.stream, ENTRY_DROPPED, LENGTH, t, t, entry.seq, len(entry.fragments))
            return None
        fragments = [entry.fragments[k] for k in range(entry.last + 1)]
        samples, _ = unpack_samples(head.packing, body, head.count)
        read = None
        if any(f.injection is not None for f in fragments):
            read = read_fragments(head.packing, head.count, fragments)
            samples = read.samples
        joined = Joined(entry.stream, entry.seq, head.frame, head.index, head.count, head.packing, samples, t,
                        completing.port, fragments, read)
        self.joined.append(joined)
        self._count(entry.stream, REASSEMBLED, "", t, t, entry.seq, len(fragments))
        return joined

    # Results
    def counters(self, stream, t, latest=False, delay=0):
        """REASSEMBLED, FRAGMENTS_DROPPED and ENTRIES_DROPPED of a stream at cycle t, each event taken at its
        earliest count time, or with latest at its latest plus delay."""
        counts = [0, 0, 0]
        for event in self.events:
            if event.stream != stream:
                continue
            when = event.latest + delay if latest else event.earliest
            if when <= t:
                counts[COUNTER_OF[event.kind]] += 1
        return counts

    def open_entries(self):
        return [(e.stream, e.seq, sorted(e.fragments), e.last) for e in self.entries]
