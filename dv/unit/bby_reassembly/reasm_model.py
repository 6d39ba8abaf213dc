"""Reassembly table after the interface specification, section Fragment reassembly.

Operations are applied in the order the unit takes them. The model keeps no
cycle timing, so a timeout is applied when the caller asks for it.
"""
from collections import Counter

from reasm_types import REASM_DONE, REASM_ENTRY_DROP, REASM_FRAGMENT_DROP

STREAMS = 8
ENTRIES = 16
STALE = 64


def sample_bytes(packing, count):
    """Sample bytes of a message, or None when the count does not divide."""
    if packing == 0:
        return 4 * count
    numerator = (28 if packing == 1 else 37) * count
    return numerator // 12 if numerator % 12 == 0 else None


class Entry:
    def __init__(self, stream, seq, arrival, order):
        self.stream = stream
        self.seq = seq
        self.arrival = arrival
        self.order = order
        self.fragments = {}
        self.last = None


class ReassemblyModel:
    def __init__(self, timeout=49152):
        self.timeout = timeout
        self.active = [True] * STREAMS
        self.newest = [None] * STREAMS
        self.entries = {}
        self.created = 0
        self.events = Counter()
        # What leaves: whole messages per port in order, completions per port as a list
        self.whole = [[], []]
        self.done = [[], []]
        # Fragments whose cells come back
        self.returned = []

    # Helpers
    def _drop_entry(self, key):
        entry = self.entries.pop(key)
        self.events[(entry.stream, REASM_ENTRY_DROP)] += 1
        self.returned.extend(entry.fragments.values())

    def _drop_alone(self, frag):
        self.events[(frag["stream"], REASM_FRAGMENT_DROP)] += 1
        self.returned.append(frag)

    def _newer(self, stream, seq):
        newest = self.newest[stream]
        return newest is None or 1 <= (seq - newest) % 256 <= 127

    def _stale(self, stream, seq):
        newest = self.newest[stream]
        return newest is not None and 64 <= (newest - seq) % 256 <= 128

    def _move_newest(self, stream, seq, keep=None):
        if not self.active[stream] or not self._newer(stream, seq):
            return
        self.newest[stream] = seq
        for key in [k for k, e in self.entries.items() if e.stream == stream and k != keep]:
            if (seq - self.entries[key].seq) % 256 >= STALE:
                self._drop_entry(key)

    # Operations
    def set_active(self, stream, active):
        self.active[stream] = active
        if not active:
            self.newest[stream] = None
            for key in [k for k, e in self.entries.items() if e.stream == stream]:
                self._drop_entry(key)

    def expire(self, now, slack=0):
        """Drop every entry older than the timeout plus slack."""
        for key in [k for k, e in self.entries.items() if (now - e.arrival) > self.timeout + slack]:
            self._drop_entry(key)

    def take(self, port, frag):
        stream, seq = frag["stream"], frag["seq"]
        if not frag["fragment"]:
            self.whole[port].append(frag)
            self._move_newest(stream, seq)
            return "whole"
        outcome = self._fragment(port, frag)
        # The stale sweep sees the table as the fragment left it, and spares its own entry
        self._move_newest(stream, seq, keep=(stream, seq))
        return outcome

    def _fragment(self, port, frag):
        stream, seq, k, last = frag["stream"], frag["seq"], frag["subseq"], frag["last"]
        key = (stream, seq)
        if not self.active[stream] or self._stale(stream, seq):
            self._drop_alone(frag)
            return "alone"
        entry = self.entries.get(key)
        if entry is not None and k in entry.fragments:
            self._drop_alone(frag)
            return "duplicate"
        if entry is not None:
            above = any(j > k for j in entry.fragments)
            if (last and entry.last is not None) or (last and above) or \
                    (entry.last is not None and entry.last < k):
                self.returned.append(frag)
                self._drop_entry(key)
                return "malformed"
            entry.fragments[k] = frag
            if last:
                entry.last = k
            return self._complete(port, key, frag)
        if len(self.entries) >= ENTRIES:
            oldest = min(self.entries, key=lambda e: self.entries[e].order)
            self._drop_entry(oldest)
            outcome = "evict"
        else:
            outcome = "create"
        entry = Entry(stream, seq, frag["arrival"], self.created)
        self.created += 1
        entry.fragments[k] = frag
        if last:
            entry.last = k
        self.entries[key] = entry
        return outcome

    def _complete(self, port, key, frag):
        entry = self.entries[key]
        if entry.last is None or len(entry.fragments) != entry.last + 1:
            return "add"
        del self.entries[key]
        ordered = [entry.fragments[j] for j in range(entry.last + 1)]
        first = ordered[0]
        total = sum(f["bytes"] for f in ordered)
        if sample_bytes(first["packing"], first["count"]) != total:
            self.events[(entry.stream, REASM_ENTRY_DROP)] += 1
            self.returned.extend(ordered)
            return "length"
        self.events[(entry.stream, REASM_DONE)] += 1
        desc = {"stream": entry.stream, "seq": entry.seq, "arrival": frag["arrival"],
                "frame": first["frame"], "index": first["index"], "count": first["count"],
                "packing": first["packing"], "chain_head": first["chain_head"],
                "chain_tail": ordered[-1]["chain_tail"],
                "chain_length": sum(f["chain_length"] for f in ordered)}
        self.done[port].append((desc, ordered))
        return "done"

    def busy_streams(self):
        return {e.stream for e in self.entries.values()}
