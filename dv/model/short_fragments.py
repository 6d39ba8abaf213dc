# Least samples over every run of cells a stream plays, for messages that come in short fragments

from bisect import bisect_left
from dataclasses import dataclass

from ecc import sample_byte_spans
from ecpri import RX_ACCEPTED, sample_bytes

CELL_BYTES = 64
# shortfall the stream's FIFO to the radio side covers, in samples
FIFO_COVER = 48
# input rate in samples per packet cycle, by radio cycles per input sample
PACKET_RATE = {4: 0.2048, 8: 0.1024, 16: 0.0512}


def cell_period(running):
    """Packet cycles a stream may wait for its next cell with `running` streams running."""
    return max(23, 5.5 * running)


@dataclass
class PlayedMessage:
    """A message as playout takes it, with the sample bytes of each fragment in subsequence order."""
    stream: int
    seq: int
    frame: int
    index: int
    count: int
    packing: int
    pieces: list


def cell_samples(packing, count, pieces):
    """Samples completed in each cell of a message whose fragments hold `pieces` sample bytes. A sample is
    completed in the cell that holds its last byte."""
    ends = [last for (_, last), _ in sample_byte_spans(packing, count)]
    out = []
    start = 0
    for length in pieces:
        for offset in range(0, length, CELL_BYTES):
            low = start + offset
            high = start + min(length, offset + CELL_BYTES)
            out.append(bisect_left(ends, high) - bisect_left(ends, low))
        start += length
    return out


def worst_run(samples, need):
    """(shortfall, first, last) of the run of cells that falls furthest behind `need` samples per cell."""
    best = (0.0, None, None)
    run = 0.0
    begin = 0
    for k, got in enumerate(samples):
        if run <= 0:
            run = 0.0
            begin = k
        run += need - got
        if run > best[0]:
            best = (run, begin, k)
    return best


def played_messages(arrivals):
    """Messages that leave the reassembly table whole, from parsed frames in arrival order.

    Fragments are grouped by stream and sequence number. Duplicates are left out, and the malformed and length
    rules of the table drop an entry. Timeouts, the stale rule and stops are not applied, so an entry they
    would drop is still taken as played. A whole message goes as it is."""
    entries = {}
    out = []
    for frame in arrivals:
        if frame.outcome != RX_ACCEPTED:
            continue
        if not frame.fragment:
            out.append(PlayedMessage(frame.stream, frame.seq, frame.frame, frame.index, frame.count, frame.packing,
                                     [len(frame.body)]))
            continue

        key = (frame.stream, frame.seq)
        parts, last = entries.get(key, ({}, None))
        k = frame.subseq
        if k in parts:
            continue
        if (frame.last and (last is not None or any(held > k for held in parts))) or \
                (last is not None and last < k):
            entries.pop(key, None)
            continue
        parts[k] = frame
        if frame.last:
            last = k
        entries[key] = (parts, last)
        if last is None or any(n not in parts for n in range(last + 1)):
            continue

        del entries[key]
        head = parts[0]
        pieces = [len(parts[n].body) for n in range(last + 1)]
        if sum(pieces) == sample_bytes(head.packing, head.count):
            out.append(PlayedMessage(frame.stream, frame.seq, head.frame, head.index, head.count, head.packing,
                                     pieces))
    return out


def short_fragment_faults(messages, cps, running):
    """Checks every stream's cells in playout order against the rule for short fragments.

    cps maps each stream to its radio cycles per input sample, and running is the number of streams running.
    Over any run of k consecutive cells the samples completed must be at least r x T x k - 48. Messages are
    taken in frame and sample index order, one after the other, even where zeros fill the positions between
    them."""
    faults = []
    period = cell_period(running)
    for stream, cycles in sorted(cps.items()):
        rate = PACKET_RATE[cycles]
        mine = [m for m in messages if m.stream == stream]
        if not mine:
            continue
        base = mine[0].frame
        order = {}
        for m in mine:
            order.setdefault(((m.frame - base) & 0xFFFF, m.index), m)

        cells = []
        owner = []
        for _, m in sorted(order.items()):
            got = cell_samples(m.packing, m.count, m.pieces)
            cells += got
            owner += [m] * len(got)
        shortfall, first, last = worst_run(cells, rate * period)
        if shortfall > FIFO_COVER:
            k = last - first + 1
            faults.append(f"stimulus breaks the short fragment rule on stream {stream}: {k} cells from seq "
                          f"{owner[first].seq} to seq {owner[last].seq} complete {sum(cells[first:last + 1])} "
                          f"samples, at least {rate * period * k - FIFO_COVER:.1f} are needed "
                          f"(r = {rate}, T = {period}, {running} streams running)")
    return faults
