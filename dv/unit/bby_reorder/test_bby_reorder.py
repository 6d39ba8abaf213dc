"""Unit tests of bby_reorder against the reference model of the sequence windows."""
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from bby_types import (BODY_FIELDS, CHAIN_FIELDS, DECIDE_DISCARD, DECIDE_NONE, DECIDE_RELEASE,
                       DECIDE_REQ, DECIDE_RSP, DECIDE_ZERO, INSERT_REQ, INSERT_RSP,
                       VERDICT_DUPLICATE, VERDICT_INSERTED, VERDICT_OUTSIDE, pack, unpack)
from reorder_model import ReorderModel

OUTCOME_NAMES = {DECIDE_NONE: "NONE", DECIDE_RELEASE: "RELEASE", DECIDE_ZERO: "ZERO",
                 DECIDE_DISCARD: "DISCARD"}


def body(frame, index, count=369, chain=None):
    head = random.randrange(8192) if chain is None else chain
    return {"frame": frame, "index": index, "count": count, "packing": 0,
            "chain_head": head, "chain_tail": (head + 23) % 8192, "chain_length": 24}


class Bench:
    """Drives both request channels, checks every response against the model."""

    def __init__(self, dut, gap_percent=0, on_decide=None):
        self.dut = dut
        self.on_decide = on_decide
        self.model = ReorderModel()
        self.inserts = deque()
        self.decides = deque()
        self.expect_ins = deque()
        self.expect_dec = deque()
        self.gap_percent = gap_percent
        self.cycle = 0
        self.results = []
        self.verdicts = []
        self.errors = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        dut.rst_ni.value = 0
        dut.ins_valid_i.value = 0
        dut.dec_valid_i.value = 0
        dut.ins_i.value = 0
        dut.dec_i.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)
        cocotb.start_soon(self._run())

    def insert(self, stream, seq, msg, at=0):
        self.inserts.append((at, {"stream": stream, "seq": seq, **msg}))

    def decide(self, stream, frame, index, ready_count, stopping=False, at=0):
        self.decides.append((at, {"stream": stream, "frame": frame, "index": index,
                                  "ready_count": ready_count, "stopping": int(stopping)}))

    def _check(self, what, ok, text):
        if not ok:
            self.errors += 1
            self.dut._log.error(f"cycle {self.cycle}: {what}: {text}")

    async def _run(self):
        dut = self.dut
        ins_driven = dec_driven = None
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            if dut.ins_rsp_valid_o.value == 1:
                got = unpack(INSERT_RSP, dut.ins_rsp_o.value.to_unsigned())
                self._check("insert response", bool(self.expect_ins), "no insert outstanding")
                if self.expect_ins:
                    want = self.expect_ins.popleft()
                    self._check("insert response", got == want, f"got {got}, want {want}")
                    self.verdicts.append(got["verdict"])
            if dut.dec_rsp_valid_o.value == 1:
                got = unpack(DECIDE_RSP, dut.dec_rsp_o.value.to_unsigned())
                self._check("decide response", bool(self.expect_dec), "no decide outstanding")
                if self.expect_dec:
                    want = self.expect_dec.popleft()
                    self._compare_decide(got, want)
                    self.results.append((got["stream"], got["outcome"]))
            fire_ins = ins_driven is not None and dut.ins_ready_o.value == 1
            fire_dec = dec_driven is not None and dut.dec_ready_o.value == 1
            await RisingEdge(dut.clk_i)
            if fire_ins:
                req = ins_driven
                msg = {k: req[k] for k in BODY_FIELDS}
                verdict = self.model.insert(req["stream"], req["seq"], msg)
                self.expect_ins.append({"stream": req["stream"], "verdict": verdict,
                                        **{k: req[k] for k in CHAIN_FIELDS}})
                self.inserts.popleft()
                ins_driven = None
            if fire_dec:
                req = dec_driven
                outcome, zero, msg, empty = self.model.decide(
                    req["stream"], req["frame"], req["index"], req["ready_count"], req["stopping"])
                self.expect_dec.append({"stream": req["stream"], "outcome": outcome,
                                        "zero_count": zero, "body": msg, "empty": int(empty)})
                self.decides.popleft()
                dec_driven = None
                if self.on_decide:
                    self.on_decide(req, outcome, zero, msg)
            if ins_driven is None and self.inserts and self.inserts[0][0] <= self.cycle \
                    and random.randrange(100) >= self.gap_percent:
                ins_driven = self.inserts[0][1]
            if dec_driven is None and self.decides and self.decides[0][0] <= self.cycle \
                    and random.randrange(100) >= self.gap_percent:
                dec_driven = self.decides[0][1]
            dut.ins_valid_i.value = int(ins_driven is not None)
            dut.ins_i.value = pack(INSERT_REQ, ins_driven) if ins_driven else 0
            dut.dec_valid_i.value = int(dec_driven is not None)
            dut.dec_i.value = pack(DECIDE_REQ, dec_driven) if dec_driven else 0

    def _compare_decide(self, got, want):
        what = f"decide stream {want['stream']}"
        self._check(what, got["stream"] == want["stream"], f"stream {got['stream']}")
        self._check(what, got["outcome"] == want["outcome"],
                    f"outcome {OUTCOME_NAMES[got['outcome']]}, want {OUTCOME_NAMES[want['outcome']]}")
        self._check(what, got["empty"] == want["empty"], f"empty {got['empty']}, want {want['empty']}")
        if want["outcome"] == DECIDE_ZERO:
            self._check(what, got["zero_count"] == want["zero_count"],
                        f"zero count {got['zero_count']}, want {want['zero_count']}")
        if want["body"] is not None:
            got_body = {k: got[k] for k in BODY_FIELDS}
            self._check(what, got_body == want["body"], f"body {got_body}, want {want['body']}")

    def idle(self):
        return not (self.inserts or self.decides or self.expect_ins or self.expect_dec)

    async def finish(self, max_cycles):
        """Cycle watchdog: every request must be answered within max_cycles."""
        start = self.cycle
        while not self.idle():
            await RisingEdge(self.dut.clk_i)
            assert self.cycle - start < max_cycles, (
                f"watchdog: {len(self.inserts)} inserts and {len(self.decides)} decides waiting, "
                f"{len(self.expect_ins)} and {len(self.expect_dec)} responses missing")
        for _ in range(4):
            await RisingEdge(self.dut.clk_i)
        assert self.errors == 0, f"{self.errors} mismatches against the model"


@cocotb.test()
async def anchoring_and_window_edges(dut):
    """First insert anchors at s - 27, then every edge of the window."""
    bench = Bench(dut)
    await bench.start()
    bench.insert(0, 100, body(5, 0))          # anchors, head 73
    bench.insert(0, 73, body(5, 100))         # offset 0
    bench.insert(0, 72, body(5, 200))         # offset 255, outside
    bench.insert(0, 136, body(5, 300))        # offset 63
    bench.insert(0, 137, body(5, 400))        # offset 64, outside
    bench.insert(0, 136 + 64, body(5, 500))   # same slot as 136, outside by offset
    bench.insert(0, 100, body(5, 600))        # duplicate
    bench.insert(0, 100 - 64, body(5, 700))   # same slot as 100 but behind the head
    bench.insert(1, 255, body(9, 0))          # anchors across wrap, head 228
    bench.insert(1, 3, body(9, 10))           # offset 31 across wrap
    bench.insert(1, 228 + 63 - 256, body(9, 20))
    bench.insert(1, 228 + 64 - 256, body(9, 30))
    await bench.finish(200)
    inserted, duplicate, outside = VERDICT_INSERTED, VERDICT_DUPLICATE, VERDICT_OUTSIDE
    assert bench.verdicts == [inserted, inserted, outside, inserted, outside, outside, duplicate,
                              outside, inserted, inserted, inserted, outside], bench.verdicts


@cocotb.test()
async def copies_two_cycles_apart(dut):
    """Same sequence number twice, two cycles and one cycle apart: one stored, one duplicate."""
    bench = Bench(dut)
    await bench.start()
    first = body(2, 0, chain=100)
    second = body(2, 0, chain=200)
    bench.insert(3, 40, first, at=10)
    bench.insert(3, 40, second, at=12)
    bench.insert(4, 40, body(2, 0, chain=300), at=12)
    bench.insert(5, 41, body(2, 0, chain=400), at=20)
    bench.insert(5, 41, body(2, 0, chain=500), at=21)
    await bench.finish(100)
    assert bench.verdicts == [VERDICT_INSERTED, VERDICT_DUPLICATE, VERDICT_INSERTED,
                              VERDICT_INSERTED, VERDICT_DUPLICATE], bench.verdicts
    bench.decide(3, 2, 0, 369, at=bench.cycle)
    bench.decide(3, 2, 369, 100, at=bench.cycle)
    await bench.finish(100)
    assert bench.results[-2:] == [(3, DECIDE_RELEASE), (3, DECIDE_ZERO)], bench.results


@cocotb.test()
async def stop_right_after_insert(dut):
    """An insert followed by a stopping decide on the next cycle discards it."""
    bench = Bench(dut)
    await bench.start()
    bench.insert(6, 7, body(1, 0), at=10)
    bench.decide(6, 0, 0, 0, stopping=True, at=11)
    bench.decide(6, 0, 0, 0, stopping=True, at=11)
    await bench.finish(100)
    assert bench.results == [(6, DECIDE_DISCARD), (6, DECIDE_NONE)], bench.results


@cocotb.test()
async def missing_message_across_wrap(dut):
    """254 and 0 stored, 255 missing: release, zero run up to 0, release."""
    bench = Bench(dut)
    await bench.start()
    bench.insert(2, 254, body(7, 0, count=100))
    bench.insert(2, 0, body(7, 200, count=100))
    await bench.finish(100)
    bench.decide(2, 7, 0, 100)
    bench.decide(2, 7, 100, 1024)
    bench.decide(2, 7, 200, 100)
    bench.decide(2, 7, 300, 50)
    await bench.finish(200)
    assert [r[1] for r in bench.results] == [DECIDE_RELEASE, DECIDE_ZERO, DECIDE_RELEASE,
                                             DECIDE_ZERO], bench.results


@cocotb.test()
async def duplicate_after_slot_reuse(dut):
    """A late copy of a released message meets the slot's next user."""
    bench = Bench(dut)
    await bench.start()
    bench.insert(5, 10, body(3, 0, count=10))
    bench.insert(5, 20, body(3, 100, count=10))
    await bench.finish(100)
    bench.decide(5, 3, 0, 10)
    await bench.finish(100)
    bench.insert(5, 74, body(3, 640, count=10))   # slot 10 again, offset 63 from head 11
    bench.insert(5, 10, body(3, 0, count=10))     # the old copy, now behind the head
    bench.insert(5, 74, body(3, 640, count=10))   # and a copy of the new one
    await bench.finish(100)
    assert bench.verdicts[-3:] == [VERDICT_INSERTED, VERDICT_OUTSIDE, VERDICT_DUPLICATE], bench.verdicts


@cocotb.test()
async def decide_meets_its_stream_again(dut):
    """Two decides of one stream back to back: the second waits and sees the first."""
    bench = Bench(dut)
    await bench.start()
    for k in range(3):
        bench.insert(7, 50 + k, body(4, 100 * k, count=100))
    bench.insert(0, 9, body(4, 0, count=100))
    await bench.finish(100)
    bench.decide(7, 4, 0, 100, at=bench.cycle + 2)
    bench.decide(7, 4, 100, 100, at=bench.cycle + 2)
    bench.decide(7, 4, 0, 100, at=bench.cycle + 2)
    bench.decide(0, 4, 0, 100, at=bench.cycle + 2)
    await bench.finish(200)
    assert bench.results[:3] == [(7, DECIDE_RELEASE), (7, DECIDE_RELEASE), (7, DECIDE_ZERO)], \
        bench.results


@cocotb.test()
async def decide_outcomes(dut):
    """Release, discard by frame and by index, zero runs capped by gap or ready count."""
    bench = Bench(dut)
    await bench.start()
    bench.insert(1, 30, body(10, 500, count=50))
    bench.insert(1, 31, body(10, 550, count=50))
    bench.insert(1, 32, body(11, 0, count=50))
    bench.insert(1, 33, body(65535, 0, count=50))
    await bench.finish(100)
    bench.decide(1, 10, 400, 1024)     # zero, gap 100
    bench.decide(1, 10, 400, 60)       # zero, ready 60
    bench.decide(1, 10, 501, 10)       # discard, index passed
    bench.decide(1, 10, 550, 10)       # release
    bench.decide(1, 10, 600, 10)       # zero, next frame: ready count
    bench.decide(1, 12, 0, 10)         # discard, frame passed
    bench.decide(1, 0, 0, 10)          # frame 65535 is one before 0: discard, empty
    bench.decide(1, 0, 0, 10)          # nothing stored: zero
    await bench.finish(200)
    outcomes = [r[1] for r in bench.results]
    assert outcomes == [DECIDE_ZERO, DECIDE_ZERO, DECIDE_DISCARD, DECIDE_RELEASE, DECIDE_ZERO,
                        DECIDE_DISCARD, DECIDE_DISCARD, DECIDE_ZERO], outcomes


@cocotb.test()
async def wide_count_and_chain(dut):
    """Counts above 4,095 and chains of up to 543 cells come back whole from the descriptor RAM."""
    bench = Bench(dut)
    await bench.start()
    lengths = [32, 512, 543, 1023]
    counts = [4096, 8191, 6000, 5000]
    for number, (length, count) in enumerate(zip(lengths, counts)):
        head = random.randrange(8192)
        bench.insert(2, 40 + number, {"frame": 7, "index": 10000 * number, "count": count,
                                      "packing": number % 3, "chain_head": head,
                                      "chain_tail": (head + length - 1) % 8192,
                                      "chain_length": length})
    await bench.finish(100)
    for number in range(len(lengths)):
        bench.decide(2, 7, 10000 * number, 100)
    await bench.finish(200)
    outcomes = [r[1] for r in bench.results]
    assert outcomes == [DECIDE_RELEASE] * len(lengths), outcomes


FRAME_SAMPLES = 4000
MSG_SAMPLES = 100


class Playout:
    """A playout stand-in per stream that walks its cursor by the model's answers."""

    def __init__(self, bench):
        self.bench = bench
        self.cursor = [0] * 8
        self.stopping = [False] * 8
        self.restart = [False] * 8

    def ask(self, stream, delay):
        frame, index = divmod(self.cursor[stream], FRAME_SAMPLES)
        ready = min(random.randrange(1, 1025), FRAME_SAMPLES - index)
        self.bench.decide(stream, frame % 65536, index, ready, self.stopping[stream],
                          at=self.bench.cycle + delay)

    def answer(self, req, outcome, zero, msg):
        stream = req["stream"]
        if outcome == DECIDE_RELEASE:
            self.cursor[stream] += msg["count"]
        elif outcome == DECIDE_ZERO:
            self.cursor[stream] += zero
        elif outcome == DECIDE_NONE:
            self.stopping[stream] = False
            self.restart[stream] = True
            return
        self.ask(stream, random.randrange(0, 12))


@cocotb.test()
async def random_traffic(dut):
    """Inserts with losses, reordering, copies and stale copies against a walking playout."""
    playout = None
    bench = Bench(dut, gap_percent=20, on_decide=lambda *a: playout.answer(*a))
    playout = Playout(bench)
    await bench.start()
    seq = [random.randrange(256) for _ in range(8)]
    base = [random.randrange(4) * FRAME_SAMPLES for _ in range(8)]
    sent = [0] * 8
    for stream in range(8):
        playout.cursor[stream] = base[stream]
        playout.ask(stream, random.randrange(200, 400))
    for _ in range(40):
        for stream in range(8):
            if playout.restart[stream]:
                playout.restart[stream] = False
                seq[stream] = random.randrange(256)
                base[stream] = playout.cursor[stream] + FRAME_SAMPLES - playout.cursor[stream] % FRAME_SAMPLES
                playout.cursor[stream] = base[stream]
                sent[stream] = 0
                playout.ask(stream, 20)
            batch = []
            for _ in range(random.randrange(2, 6)):
                position = base[stream] + MSG_SAMPLES * sent[stream]
                frame, index = divmod(position, FRAME_SAMPLES)
                msg = body(frame % 65536, index, count=MSG_SAMPLES)
                batch.append(((seq[stream] + sent[stream]) % 256, msg))
                sent[stream] += 1
            if random.randrange(3) == 0:
                random.shuffle(batch)
            for number, msg in batch:
                if random.randrange(12):
                    bench.insert(stream, number, msg)
                if random.randrange(6) == 0:
                    bench.insert(stream, number, dict(msg, chain_head=random.randrange(8192)))
                if random.randrange(25) == 0:
                    bench.insert(stream, (number + random.randrange(256)) % 256, msg)
            if random.randrange(25) == 0:
                playout.stopping[stream] = True
        for _ in range(60):
            await RisingEdge(dut.clk_i)
    for stream in range(8):
        playout.stopping[stream] = True
    await bench.finish(6000)
    counts = {name: sum(1 for r in bench.results if r[1] == code) for code, name in OUTCOME_NAMES.items()}
    verdicts = {v: bench.verdicts.count(v) for v in (VERDICT_INSERTED, VERDICT_DUPLICATE, VERDICT_OUTSIDE)}
    dut._log.info(f"decide outcomes {counts}, verdicts {verdicts}")
    assert all(counts[name] > 0 for name in OUTCOME_NAMES.values()), counts
    assert all(verdicts.values()), verdicts
