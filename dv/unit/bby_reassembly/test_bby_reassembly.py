"""Unit tests of bby_reassembly against the table model, with stand-ins for the cell manager and window."""
import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from reasm_model import ReassemblyModel, sample_bytes
from reasm_types import (CHAIN, EVENT_NAMES, FRAG_DESC, LINK_WRITE, MSG_DESC, REASM_DONE,
                         REASM_ENTRY_DROP, REASM_FRAGMENT_DROP, pack, unpack, width)

CELLS = 8192
FRAG_W = width(FRAG_DESC)
DESC_W = width(MSG_DESC)
WHOLE_LATENCY = 2
SPACING = 8


def known_bits(value):
    """The value with unknown bits read as 0, for buses whose idle lanes are unset."""
    return int(str(value).translate(str.maketrans("xXzZ", "0000")), 2)


class Bench:
    def __init__(self, dut, join_percent=100, ret_percent=100, desc_percent=100, timeout=49152):
        self.dut = dut
        self.model = ReassemblyModel(timeout)
        self.timeout = timeout
        self.join_percent = join_percent
        self.ret_percent = ret_percent
        self.desc_percent = desc_percent
        self.free = deque(range(CELLS))
        self.links = {}
        self.returned = set()
        self.owner = {}
        self.offers = [deque(), deque()]
        self.cycle = 0
        self.time = 1_000_000
        self.errors = 0
        self.events = Counter()
        self.seen_whole = [[], []]
        self.seen_done = [[], []]
        self.done_matched = [0, 0]
        self.whole_latency = Counter()
        self.done_latency = []
        self.accepted_at = {}
        self.intake_wait = 0
        self.check_busy = True
        self.exact = True
        self.fast_cells = set()
        self.ret_head = None
        self.running = False
        self.active = [1] * 8
        self.joins = 0
        self.returns = 0
        self.taken = []

    def check(self, ok, text):
        if not ok:
            self.errors += 1
            if self.errors <= 20:
                self.dut._log.error(f"cycle {self.cycle}: {text}")

    # Stimulus
    def chain(self, nbytes):
        """Fresh cells for nbytes, linked as the parser links them."""
        count = max(1, -(-nbytes // 64))
        cells = [self.free.popleft() for _ in range(count)]
        for a, b in zip(cells, cells[1:]):
            self.links[a] = (b, 64)
        for cell in cells:
            self.returned.discard(cell)
        return cells

    def whole(self, stream, seq, packing=0, count=12):
        nbytes = sample_bytes(packing, count)
        cells = self.chain(nbytes)
        return {"fragment": 0, "last": 1, "subseq": 0, "bytes": nbytes & 0x7FF, "stream": stream,
                "seq": seq, "arrival": 0, "frame": random.randrange(1 << 16),
                "index": random.randrange(1 << 20), "count": count, "packing": packing,
                "chain_head": cells[0], "chain_tail": cells[-1], "chain_length": len(cells),
                "cells": cells}

    def fragments(self, stream, seq, sizes, packing=0, count=None, lasts=None):
        """Fragments of one message with the given sample bytes each, in subsequence order."""
        total = sum(sizes)
        if count is None:
            count = {0: total // 4, 1: total * 12 // 28, 2: total * 12 // 37}[packing]
        frame, index = random.randrange(1 << 16), random.randrange(1 << 20)
        out = []
        for k, nbytes in enumerate(sizes):
            cells = self.chain(nbytes)
            header = (frame, index, count, packing) if k == 0 else (
                random.randrange(1 << 16), random.randrange(1 << 24), random.randrange(1 << 13),
                random.randrange(3))
            last = (k == len(sizes) - 1) if lasts is None else lasts[k]
            out.append({"fragment": 1, "last": int(last), "subseq": k, "bytes": nbytes,
                        "stream": stream, "seq": seq, "arrival": 0, "frame": header[0],
                        "index": header[1], "count": header[2], "packing": header[3],
                        "chain_head": cells[0], "chain_tail": cells[-1],
                        "chain_length": len(cells), "cells": cells})
        return out

    def message(self, stream, seq, pieces=None, packing=None, count=None):
        """A message that passes the length check, split into pieces fragments at random bytes."""
        packing = random.randrange(3) if packing is None else packing
        if count is None:
            count = 12 * random.randrange(1, 40)
        total = sample_bytes(packing, count)
        pieces = random.randrange(2, 6) if pieces is None else pieces
        pieces = max(1, min(pieces, total, 32))
        cuts = sorted(random.sample(range(1, total), pieces - 1)) if pieces > 1 else []
        bounds = [0] + cuts + [total]
        sizes = [b - a for a, b in zip(bounds, bounds[1:])]
        while max(sizes) > 1476:
            return self.message(stream, seq, pieces + 1, packing, count)
        return self.fragments(stream, seq, sizes, packing, count)

    def offer(self, port, desc, gap=SPACING, at=0):
        self.offers[port].append((gap, desc, at))

    def forget(self, frags):
        """Cells of fragments that are never sent go straight back to the pool."""
        for frag in frags:
            self.free.extend(frag["cells"])

    # Clock-by-clock driver and monitor
    async def start(self, active=None):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        dut.rst_ni.value = 0
        dut.frag_valid_i.value = 0
        dut.frag_i.value = 0
        dut.desc_ready_i.value = 0
        dut.join_ready_i.value = 0
        dut.ret_ready_i.value = 0
        dut.timeout_i.value = self.timeout
        dut.time_now_i.value = self.time
        dut.stream_active_i.value = 0xFF
        for _ in range(4):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)
        self.running = True
        cocotb.start_soon(self._run())

    def set_active(self, stream, active):
        self.active[stream] = int(active)
        self.model.set_active(stream, active)
        self.dut.stream_active_i.value = sum(a << s for s, a in enumerate(self.active))

    def _walk(self, head, tail, length):
        cells = [head]
        while len(cells) < length:
            link = self.links.get(cells[-1])
            if link is None:
                return cells, False
            cells.append(link[0])
        return cells, cells[-1] == tail

    def _take_chain(self, cells, what):
        for cell in cells:
            self.check(cell not in self.returned, f"{what}: cell {cell} given back twice")
            self.returned.add(cell)
            self.free.append(cell)

    def _check_done(self, port, got):
        if not self.exact:
            cells, ok = self._walk(got["chain_head"], got["chain_tail"], got["chain_length"])
            self.check(ok, f"message {got}: chain does not walk to its tail")
            self._take_chain(cells, "message")
            return
        want_list = self.model.done[port]
        match = None
        for i, (want, frags) in enumerate(want_list):
            if (want["stream"], want["seq"], want["arrival"]) == (got["stream"], got["seq"], got["arrival"]):
                match = i
                break
        self.check(match is not None, f"port {port}: unexpected message {got}")
        if match is None:
            return
        want, frags = want_list.pop(match)
        self.done_matched[port] += 1
        self.check(got == want, f"port {port}: message {got}, want {want}")
        cells, ok = self._walk(got["chain_head"], got["chain_tail"], got["chain_length"])
        expected = [c for f in frags for c in f["cells"]]
        self.check(ok and cells == expected, f"message {got['stream']}/{got['seq']}: chain {cells}, want {expected}")
        for f in frags[:-1]:
            link = self.links.get(f["chain_tail"])
            tail_bytes = (f["bytes"] - 1) % 64 + 1
            self.check(link is not None and link[1] == tail_bytes,
                       f"fragment {f['subseq']} of {got['stream']}/{got['seq']}: tail link {link}, "
                       f"want {tail_bytes} bytes")
        self._take_chain(cells, "message")

    async def _run(self):
        dut = self.dut
        driven = [None, None]
        waited = [0, 0]
        gap = [0, 0]
        while self.running:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            self.time += 1
            dut.time_now_i.value = self.time % (1 << 40)

            # Monitor
            ready = dut.frag_ready_o.value.to_unsigned()
            accepted = [driven[p] is not None and bool(ready >> p & 1) for p in range(2)]
            valid = dut.desc_valid_o.value.to_unsigned()
            desc_ready = dut.desc_ready_i.value.to_unsigned()
            descs = known_bits(dut.desc_o.value) if valid else 0
            for port in range(2):
                if valid >> port & 1 and desc_ready >> port & 1:
                    got = unpack(MSG_DESC, descs >> (port * DESC_W) & ((1 << DESC_W) - 1))
                    key = (port, got["stream"], got["seq"], got["arrival"])
                    if self.accepted_at.get(key) is not None:
                        latency = self.cycle - self.accepted_at.pop(key)
                    else:
                        latency = None
                    if got["arrival"] & 1:
                        self.seen_done[port].append(got)
                        self.done_latency.append(latency)
                        self._check_done(port, got)
                    else:
                        self.whole_latency[latency] += 1
                        self.seen_whole[port].append(got)
                        want = self.model.whole[port].pop(0) if self.model.whole[port] else None
                        fields = {k: want[k] for k, _ in MSG_DESC} if want else None
                        self.check(got == fields, f"port {port}: whole message {got}, want {fields}")
                        if want:
                            self._take_chain(want["cells"], "whole message")
            if dut.join_valid_o.value == 1 and dut.join_ready_i.value == 1:
                join = unpack(LINK_WRITE, dut.join_o.value.to_unsigned())
                self.joins += 1
                self.check(join["cell"] not in self.returned and join["next"] not in self.returned,
                           f"join {join} touches a returned cell")
                self.check(1 <= join["bytes"] <= 64, f"join {join} byte count")
                self.links[join["cell"]] = (join["next"], join["bytes"])
            if dut.ret_valid_o.value == 1 and dut.ret_ready_i.value == 1:
                chain = unpack(CHAIN, dut.ret_chain_o.value.to_unsigned())
                self.returns += 1
                cells, ok = self._walk(chain["chain_head"], chain["chain_tail"], chain["chain_length"])
                self.check(ok, f"returned chain {chain} does not walk to its tail ({cells})")
                self._take_chain(cells, "return")
            self.ret_head = None
            if dut.ret_valid_o.value == 1:
                self.ret_head = unpack(CHAIN, dut.ret_chain_o.value.to_unsigned())["chain_head"]
            if dut.event_valid_o.value == 1:
                kind = dut.event_o.value.to_unsigned()
                self.check(kind in EVENT_NAMES, f"event code {kind}")
                self.events[(dut.event_stream_o.value.to_unsigned(), kind)] += 1
            if self.check_busy:
                busy = dut.busy_o.value.to_unsigned()
                for stream in self.model.busy_streams():
                    self.check(busy >> stream & 1, f"stream {stream} holds an entry but is not busy")

            # Intake
            for port in range(2):
                if driven[port] is not None:
                    if accepted[port]:
                        self.intake_wait = max(self.intake_wait, waited[port])
                        frag = driven[port]
                        key = (port, frag["stream"], frag["seq"], frag["arrival"])
                        self.accepted_at[key] = self.cycle
                        self.taken.append((self.cycle, port, frag["fragment"], frag["stream"]))
                        self.model.expire(frag["arrival"], slack=64)
                        self.model.take(port, frag)
                        driven[port] = None
                        gap[port] = 0
                    else:
                        waited[port] += 1
                else:
                    gap[port] += 1

            await RisingEdge(dut.clk_i)
            dut.join_ready_i.value = int(random.randrange(100) < self.join_percent)
            dut.ret_ready_i.value = int(self.ret_head in self.fast_cells or random.randrange(100) < self.ret_percent)
            dut.desc_ready_i.value = sum(int(random.randrange(100) < self.desc_percent) << p for p in range(2))
            for port in range(2):
                if driven[port] is None and self.offers[port] and gap[port] + 1 >= self.offers[port][0][0] \
                        and self.cycle >= self.offers[port][0][2]:
                    frag = self.offers[port].popleft()[1]
                    # Odd arrival times mark fragments, even ones whole messages
                    frag["arrival"] = (self.time & ~1) | frag["fragment"]
                    driven[port] = frag
                    waited[port] = 0
            value = 0
            for port in (1, 0):
                value = (value << FRAG_W) | (pack(FRAG_DESC, driven[port]) if driven[port] else 0)
            dut.frag_i.value = value
            dut.frag_valid_i.value = sum(int(driven[p] is not None) << p for p in range(2))

    async def idle(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)

    async def drain(self, limit=20000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            if not self.offers[0] and not self.offers[1] and self.dut.frag_valid_i.value == 0:
                break
        await self.idle(200)

    async def finish(self, flush=True):
        """Time every entry out, then compare counters, cells and outputs."""
        await self.drain()
        if flush:
            self.check_busy = False
            self.dut.timeout_i.value = 0
            await self.idle(100)
            self.model.expire(self.time + self.timeout + 1)
            self.dut.timeout_i.value = self.timeout
        await self.idle(300)
        self.running = False
        await RisingEdge(self.dut.clk_i)
        got = +self.events
        if self.exact:
            for port in range(2):
                self.check(not self.model.whole[port],
                           f"port {port}: {len(self.model.whole[port])} whole messages missing")
                self.check(not self.model.done[port], f"port {port}: {len(self.model.done[port])} messages missing")
            for frag in self.model.returned:
                for cell in frag["cells"]:
                    self.check(cell in self.returned,
                               f"cell {cell} of {frag['stream']}/{frag['seq']}/{frag['subseq']} not returned")
            want = +self.model.events
            self.check(got == want, f"events {dict(got)}, want {dict(want)}")
        self.check(self.dut.busy_o.value.to_unsigned() == 0, "busy after the drain")
        self.check(self.intake_wait < 8, f"a descriptor waited {self.intake_wait} cycles at the intake")
        self.check(len(self.free) == CELLS, f"{CELLS - len(self.free)} cells not accounted for")
        self.dut._log.info(f"whole latency {dict(self.whole_latency)}, reassembled latency "
                           f"max {max([l for l in self.done_latency if l is not None], default=None)}, "
                           f"joins {self.joins}, returns {self.returns}, events {dict(got)}, "
                           f"intake wait max {self.intake_wait}")
        assert self.errors == 0, f"{self.errors} errors"


def counts(bench, kind):
    return sum(n for (s, k), n in bench.events.items() if k == kind)


@cocotb.test()
async def whole_messages_fixed_latency(dut):
    """Whole messages pass in order per port, two cycles after they are taken."""
    bench = Bench(dut)
    await bench.start()
    for i in range(60):
        bench.offer(i % 2, bench.whole(i % 8, i), gap=random.choice([8, 9, 12]))
    await bench.finish(flush=False)
    assert set(bench.whole_latency) == {WHOLE_LATENCY}, f"latencies {dict(bench.whole_latency)}"
    assert sum(len(s) for s in bench.seen_whole) == 60


@cocotb.test()
async def fragments_in_order_and_reversed(dut):
    """Messages of each packing in 2 to 32 fragments, in order, reversed and shuffled, on either port."""
    bench = Bench(dut, join_percent=60)
    await bench.start()
    seq = 0
    for pieces in (2, 3, 5, 8, 32):
        for order in ("forward", "reverse", "shuffle"):
            for packing in range(3):
                frags = bench.message(packing % 8, seq, pieces=pieces, packing=packing,
                                      count=12 * random.randrange(max(1, pieces), 40))
                if order == "reverse":
                    frags.reverse()
                elif order == "shuffle":
                    random.shuffle(frags)
                port = random.randrange(2)
                for frag in frags:
                    bench.offer(port, frag)
                seq = (seq + 1) % 256
    await bench.finish(flush=False)
    assert counts(bench, REASM_DONE) == 45
    assert counts(bench, REASM_FRAGMENT_DROP) == 0 and counts(bench, REASM_ENTRY_DROP) == 0


@cocotb.test()
async def one_byte_fragments(dut):
    """One-byte and one-cell fragments, joined with byte counts of 1 and 64."""
    bench = Bench(dut, join_percent=30)
    await bench.start()
    frags = bench.fragments(1, 7, [1] * 16, packing=0, count=4)
    frags += bench.fragments(2, 9, [64, 64, 1, 63, 64], packing=0, count=64)
    for i, frag in enumerate(frags):
        bench.offer(i % 2, frag, gap=random.choice([8, 8, 20]))
    await bench.finish(flush=False)
    assert counts(bench, REASM_DONE) == 2


@cocotb.test()
async def both_ports_same_cycle(dut):
    """Two fragments of one new message offered in the same cycle on both ports take one entry."""
    bench = Bench(dut)
    await bench.start()
    for seq in range(20):
        frags = bench.message(seq % 8, seq, pieces=2, count=12 * random.randrange(1, 20))
        assert len(frags) == 2
        random.shuffle(frags)
        bench.offer(0, frags[0], at=40 * (seq + 1))
        bench.offer(1, frags[1], at=40 * (seq + 1))
    await bench.finish(flush=False)
    assert counts(bench, REASM_DONE) == 20
    assert counts(bench, REASM_ENTRY_DROP) == 0


@cocotb.test()
async def duplicates_and_malformed(dut):
    """A duplicate fragment, a second E, a fragment above the last and a length mismatch."""
    bench = Bench(dut)
    await bench.start()
    frags = bench.message(0, 1, pieces=3)
    copy = dict(frags[1], cells=bench.chain(frags[1]["bytes"]))
    copy["chain_head"], copy["chain_tail"] = copy["cells"][0], copy["cells"][-1]
    for frag in [frags[0], frags[1], copy, frags[2]]:
        bench.offer(0, frag)
    # A second E at another subsequence
    bad = bench.fragments(1, 2, [40, 40, 40], lasts=[0, 1, 1])
    for frag in [bad[1], bad[2]]:
        bench.offer(1, frag)
    bench.forget([bad[0]])
    # A fragment above the last one
    bad = bench.fragments(2, 3, [40, 40, 40], lasts=[0, 1, 0])
    for frag in [bad[1], bad[2]]:
        bench.offer(0, frag)
    bench.forget([bad[0]])
    # A length that disagrees with the count
    bad = bench.fragments(3, 4, [100, 60], packing=0, count=41)
    for frag in bad:
        bench.offer(1, frag)
    # E with a subsequence below one already held
    bad = bench.fragments(4, 5, [40, 40, 40, 40], lasts=[0, 1, 0, 0])
    for frag in [bad[3], bad[1]]:
        bench.offer(0, frag)
    bench.forget([bad[0], bad[2]])
    await bench.finish()
    assert bench.events[(0, REASM_FRAGMENT_DROP)] == 1 and bench.events[(0, REASM_DONE)] == 1
    for stream in (1, 2, 3, 4):
        assert bench.events[(stream, REASM_ENTRY_DROP)] == 1, f"stream {stream}"


@cocotb.test()
async def table_full_and_recovery(dut):
    """Twenty messages each lose a fragment, the oldest are evicted, then whole messages complete again."""
    bench = Bench(dut, ret_percent=50)
    await bench.start()
    for seq in range(20):
        frags = bench.message(seq % 4, seq, pieces=3)
        bench.offer(seq % 2, frags[0])
        bench.offer(seq % 2, frags[2])
        bench.forget([frags[1]])
    for seq in range(20, 40):
        for frag in bench.message(seq % 4, seq, pieces=4):
            bench.offer(seq % 2, frag)
    await bench.finish()
    assert counts(bench, REASM_DONE) == 20
    assert counts(bench, REASM_ENTRY_DROP) == 20


@cocotb.test()
async def lost_fragment_then_many_messages(dut):
    """Fragment 0 of one message is lost, and 512 more messages of the stream follow."""
    bench = Bench(dut, join_percent=70, ret_percent=70)
    await bench.start()
    frags = bench.message(5, 0, pieces=2)
    bench.offer(0, frags[1])
    bench.forget([frags[0]])
    for n in range(1, 513):
        seq = n % 256
        if n % 3 == 0:
            bench.offer(n % 2, bench.whole(5, seq))
        else:
            for frag in bench.message(5, seq, pieces=2, count=12 * random.randrange(1, 6)):
                bench.offer(n % 2, frag)
    await bench.finish(flush=False)
    assert bench.events[(5, REASM_ENTRY_DROP)] == 1
    assert bench.events[(5, REASM_DONE)] == 512 - 512 // 3


@cocotb.test()
async def timeout_drops_entry(dut):
    """An entry whose message lost a fragment is dropped once it is older than the timeout."""
    bench = Bench(dut, timeout=3000)
    await bench.start()
    frags = bench.message(6, 10, pieces=3)
    bench.offer(0, frags[0])
    bench.offer(0, frags[2])
    bench.forget([frags[1]])
    await bench.drain()
    bench.check_busy = False
    await bench.idle(3000 + 100)
    assert bench.events[(6, REASM_ENTRY_DROP)] == 1, "entry not dropped after the timeout"
    bench.model.expire(bench.time)
    bench.check_busy = True
    # A late fragment now makes a new entry, which completes with the rest resent
    for frag in bench.message(6, 11, pieces=2):
        bench.offer(1, frag)
    await bench.finish(flush=False)
    assert bench.events[(6, REASM_DONE)] == 1


@cocotb.test()
async def timeout_not_early(dut):
    """An entry younger than the timeout is kept."""
    bench = Bench(dut, timeout=3000)
    await bench.start()
    frags = bench.message(6, 10, pieces=3)
    bench.offer(0, frags[0])
    await bench.drain()
    await bench.idle(2400)
    assert bench.events[(6, REASM_ENTRY_DROP)] == 0, "entry dropped before its timeout"
    bench.offer(0, frags[1])
    bench.offer(0, frags[2])
    await bench.finish(flush=False)
    assert bench.events[(6, REASM_DONE)] == 1


@cocotb.test()
async def stop_with_entries(dut):
    """A stop drops the stream's entries and its newest sequence number, and fragments of a stopped stream."""
    bench = Bench(dut, ret_percent=40)
    await bench.start()
    for seq in range(6):
        frags = bench.message(3, seq, pieces=4)
        for frag in frags[:2]:
            bench.offer(seq % 2, frag)
        bench.forget(frags[2:])
    for frag in bench.message(4, 0, pieces=3):
        bench.offer(0, frag)
    await bench.drain()
    assert bench.dut.busy_o.value.to_unsigned() >> 3 & 1
    bench.set_active(3, False)
    await bench.idle(3)
    bench.check_busy = False
    for _ in range(400):
        await RisingEdge(dut.clk_i)
        if not bench.dut.busy_o.value.to_unsigned() >> 3 & 1:
            break
    assert not bench.dut.busy_o.value.to_unsigned() >> 3 & 1, "stream 3 still busy"
    assert bench.events[(3, REASM_ENTRY_DROP)] == 6
    frags = bench.message(3, 200, pieces=2)
    bench.offer(1, frags[0])
    await bench.drain()
    bench.set_active(3, True)
    bench.check_busy = True
    bench.offer(1, frags[1])
    await bench.finish(flush=True)
    assert bench.events[(3, REASM_FRAGMENT_DROP)] == 1
    assert bench.events[(4, REASM_DONE)] == 1


@cocotb.test()
async def whole_beside_fragment(dut):
    """A whole message that moves the newest and a fragment of the same stream, offered together on both ports."""
    bench = Bench(dut)
    await bench.start()
    distances = [1, 30, 63, 64, 65, 127, 128, 129, 192]
    seqs = [0] * 8
    start = 20
    for trial in range(36):
        stream = trial % 8
        seq = seqs[stream]
        ahead = distances[trial % len(distances)]
        frags = bench.message(stream, seq, pieces=3, count=12 * random.randrange(1, 10))
        whole_port = trial // 8 % 2
        # The port taken last loses the next tie, so this picks which of the pair goes first
        bench.offer(whole_port if trial % 2 else 1 - whole_port, frags[0], at=start)
        bench.offer(whole_port, bench.whole(stream, (seq + ahead) % 256), at=start + 20)
        bench.offer(1 - whole_port, frags[1], at=start + 20)
        bench.offer(1 - whole_port, frags[2], at=start + 40)
        seqs[stream] = (seq + ahead + 1) % 256
        start += 60
    await bench.finish()
    pairs = Counter()
    for (cycle, _, fragment, stream), (later, _, later_fragment, later_stream) in zip(bench.taken, bench.taken[1:]):
        if stream == later_stream and fragment != later_fragment:
            pairs[(later - cycle, later_fragment)] += 1
    assert pairs[(1, 0)] > 0, f"no whole message right behind a fragment: {dict(pairs)}"
    assert pairs[(2, 1)] > 0, f"no fragment right behind a whole message: {dict(pairs)}"
    assert set(bench.whole_latency) == {WHOLE_LATENCY}, f"latencies {dict(bench.whole_latency)}"
    assert counts(bench, REASM_FRAGMENT_DROP) > 0 and counts(bench, REASM_ENTRY_DROP) > 0


@cocotb.test()
async def line_rate_one_cell_fragments(dut):
    """One-cell fragments on both ports every 8 cycles, with a slow cell manager."""
    bench = Bench(dut, join_percent=50, ret_percent=50)
    await bench.start()
    seqs = [0] * 8
    for n in range(48):
        stream = n % 8
        sizes = [random.randrange(1, 65) for _ in range(7)]
        sizes.append(4 + (-sum(sizes)) % 4)
        frags = bench.fragments(stream, seqs[stream], sizes, packing=0)
        seqs[stream] += 1
        for frag in frags:
            bench.offer(n % 2, frag)
    await bench.finish()
    assert bench.intake_wait < 8


@cocotb.test()
async def drop_burst_keeps_every_cell(dut):
    """Two stops drop 32 long entries while returns are slow, so new messages find every entry being freed."""
    bench = Bench(dut, ret_percent=5)
    bench.exact = False
    await bench.start()
    for burst in range(2):
        for seq in range(16):
            frags = bench.fragments(0, 16 * burst + seq, [64] * 16, packing=0)
            bench.forget(frags[15:])
            for frag in frags[:15]:
                bench.offer(seq % 2, frag, gap=8)
        await bench.drain()
        bench.check_busy = False
        bench.set_active(0, False)
        await bench.idle(2)
        bench.set_active(0, True)
    # Interleaved, so that several entries are needed at once. A fragment dropped alone comes back
    # soon after the chain that holds the return port, and they come slowly enough for that.
    messages = [bench.message(1 + seq % 7, seq // 7, pieces=3, count=12 * random.randrange(1, 10))
                for seq in range(40)]
    bench.fast_cells = {f["chain_head"] for frags in messages for f in frags}
    for k in range(3):
        for seq, frags in enumerate(messages):
            bench.offer(seq % 2, frags[k], gap=60)
    await bench.drain()
    bench.ret_percent = 100
    await bench.finish()
    assert counts(bench, REASM_ENTRY_DROP) >= 32
    assert counts(bench, REASM_FRAGMENT_DROP) > 0, "no fragment found every entry being freed"


async def random_traffic(dut, seed, messages, loss=0.05):
    random.seed(seed)
    bench = Bench(dut, join_percent=random.choice([30, 60, 100]), ret_percent=random.choice([25, 50, 100]),
                  desc_percent=random.choice([50, 90, 100]))
    await bench.start()
    seqs = [0] * 8
    streams = [deque(), deque()]
    for _ in range(messages):
        stream = random.randrange(8)
        seq = seqs[stream]
        seqs[stream] = (seq + 1) % 256
        port = random.randrange(2)
        if random.random() < 0.3:
            streams[port].append(bench.whole(stream, seq))
            continue
        frags = bench.message(stream, seq, pieces=random.randrange(2, 7))
        if random.random() < 0.3:
            random.shuffle(frags)
        if random.random() < loss:
            bench.forget([frags.pop(random.randrange(len(frags)))])
        if random.random() < 0.03:
            frag = random.choice(frags)
            copy = dict(frag, cells=bench.chain(frag["bytes"]))
            copy["chain_head"], copy["chain_tail"] = copy["cells"][0], copy["cells"][-1]
            frags.append(copy)
        for frag in frags:
            streams[random.randrange(2) if random.random() < 0.2 else port].append(frag)
    for port in range(2):
        for frag in streams[port]:
            bench.offer(port, frag, gap=random.choice([8, 8, 9, 12, 30]))
    await bench.finish()
    return bench


@cocotb.test()
async def random_mix_seed_1(dut):
    """Random messages, losses, duplicates and both ports, seed 1."""
    await random_traffic(dut, 1, 300)


@cocotb.test()
async def random_mix_seed_2(dut):
    """Random messages with more loss, seed 2."""
    await random_traffic(dut, 2, 300, loss=0.2)


@cocotb.test()
async def reset_in_mid_traffic(dut):
    """A reset with entries, joins and returns in flight leaves a clean unit."""
    bench = Bench(dut, join_percent=30, ret_percent=30)
    await bench.start()
    for seq in range(30):
        for frag in bench.message(seq % 8, seq, pieces=4):
            bench.offer(seq % 2, frag)
    await bench.idle(150)
    bench.running = False
    await bench.idle(2)
    dut.frag_valid_i.value = 0
    dut.rst_ni.value = 0
    await bench.idle(3)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)
    for name in ("desc_valid_o", "join_valid_o", "ret_valid_o", "event_valid_o", "busy_o"):
        assert known_bits(getattr(dut, name).value) == 0, f"{name} after reset"
    fresh = Bench(dut)
    fresh.running = True
    cocotb.start_soon(fresh._run())
    for seq in range(10):
        for frag in fresh.message(seq % 8, seq, pieces=3):
            fresh.offer(seq % 2, frag)
    await fresh.finish(flush=False)
    assert counts(fresh, REASM_DONE) == 10
