"""Unit tests of bby_window: classes by time from the air time, verdicts from a reorder stand-in."""
import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from bby_types import (BODY_FIELDS, CHAIN_FIELDS, INSERT_REQ, INSERT_RSP, MSG_DESC,
                       VERDICT_DUPLICATE, VERDICT_INSERTED, pack, unpack, width)
from reorder_model import ReorderModel

ON_TIME, EARLY, LATE, DUPLICATE, OUTSIDE, DISABLED, MISPLACED = range(7)
CLASS_NAMES = ["on time", "early", "late", "duplicate", "outside", "disabled", "misplaced"]
STREAMS = 8
CPS_SHIFT = {0: 2, 1: 3, 2: 4}

# stream_cfg_t, most significant field first
CFG = [("rate", 2), ("packing", 2), ("interp", 4), ("decim", 4), ("coef_set", 3), ("phase", 3), ("delay_drop", 6),
       ("early_limit", 24), ("late_limit", 24), ("timing_advance", 24), ("arm_frame", 16), ("gain", 18)]
EPOCH = [("frame", 16), ("epoch", 40), ("period", 24)]
# switch_cfg_t
SWITCH_CFG = [("rate", 2), ("interp", 4), ("decim", 4), ("coef_set", 3), ("phase", 3), ("gain", 18)]
RATE_122M88, RATE_61M44, RATE_30M72 = 0, 1, 2


class Config:
    def __init__(self):
        self.period = 4_915_200
        self.epoch = 1_000_000_000
        self.frame = 100
        self.active = [1] * STREAMS
        self.switch = [{"armed": 0, "frame": 0, "rate": 0} for _ in range(STREAMS)]
        self.kept = [[] for _ in range(STREAMS)]
        self.streams = []
        for stream in range(STREAMS):
            self.streams.append({"rate": stream % 3, "packing": 0, "interp": 1, "decim": 1,
                                 "coef_set": 0, "delay_drop": 0,
                                 "early_limit": 50_000 + 1000 * stream,
                                 "late_limit": 2_048 + 100 * stream,
                                 "timing_advance": 3_000 + 7 * stream, "arm_frame": 0,
                                 "gain": 0x20000})

    def distance(self, frame):
        delta = (frame - self.frame) % 65536
        return delta - 65536 if delta >= 32768 else delta

    def rate_of(self, stream, frame):
        """Rate of a frame: the armed switch, else the earliest kept boundary after it, else CFG."""
        switch = self.switch[stream]
        if switch["armed"] and self.distance(frame) >= self.distance(switch["frame"]):
            return switch["rate"]
        after = [(self.distance(b), rate) for b, rate in self.kept[stream]
                 if self.distance(frame) < self.distance(b)]
        if after:
            return min(after)[1]
        return self.streams[stream]["rate"]

    def set_frame(self, frame, epoch):
        """A new FRAME_NOW, and every boundary that is now 16,384 to 32,767 frames behind goes."""
        self.frame = frame % 65536
        self.epoch = epoch % (1 << 40)
        for stream in range(STREAMS):
            self.kept[stream] = [(b, rate) for b, rate in self.kept[stream]
                                 if not 16384 <= (self.frame - b) % 65536 <= 32767]

    def arm(self, stream, frame, rate):
        self.switch[stream] = {"armed": 1, "frame": frame % 65536, "rate": rate}

    def take(self, stream):
        switch = self.switch[stream]
        self.kept[stream] = (self.kept[stream] + [(switch["frame"], self.streams[stream]["rate"])])[-2:]
        self.streams[stream]["rate"] = switch["rate"]
        switch["armed"] = 0

    def set_active(self, stream, active):
        self.active[stream] = active
        if not active:
            self.kept[stream] = []
            self.switch[stream]["armed"] = 0

    def air(self, stream, frame, index, rate=None):
        delta = max(-2048, min(2047, self.distance(frame)))
        cfg = self.streams[stream]
        rate = self.rate_of(stream, frame) if rate is None else rate
        return (self.epoch + delta * self.period + (index << CPS_SHIFT[rate])
                + cfg["timing_advance"]) % (1 << 40)

    def samples_in_frame(self, stream, frame=None, rate=None):
        if rate is None:
            rate = self.rate_of(stream, self.frame if frame is None else frame)
        return self.period >> CPS_SHIFT[rate]

    def time_class(self, desc, rate=None):
        """Class by time, None when on time; rate forces a rate in place of the frame's own."""
        stream = desc["stream"]
        cfg = self.streams[stream]
        if not self.active[stream]:
            return DISABLED
        if desc["index"] + desc["count"] > self.samples_in_frame(stream, desc["frame"], rate):
            return MISPLACED
        lead = (self.air(stream, desc["frame"], desc["index"], rate) - desc["arrival"]) % (1 << 40)
        if lead >= 1 << 39:
            lead -= 1 << 40
        if lead > cfg["early_limit"]:
            return EARLY
        if lead < cfg["late_limit"]:
            return LATE
        return None


class Bench:
    def __init__(self, dut, ready_percent=100, ret_percent=100):
        self.dut = dut
        self.config = Config()
        self.reorder = ReorderModel()
        self.ready_percent = ready_percent
        self.ret_percent = ret_percent
        self.offers = [deque(), deque()]
        self.expected = Counter()
        self.observed = Counter()
        self.expected_returns = Counter()
        self.observed_returns = Counter()
        self.expected_inserts = deque()
        self.responses = deque()
        self.outstanding = [0] * STREAMS
        self.cycle = 0
        self.errors = 0
        self.max_wait = 0
        self.accepted = 0

    def _check(self, ok, text):
        if not ok:
            self.errors += 1
            self.dut._log.error(f"cycle {self.cycle}: {text}")

    def drive_config(self):
        dut = self.dut
        value = 0
        for stream in reversed(range(STREAMS)):
            value = (value << width(CFG)) | pack(CFG, self.config.streams[stream])
        dut.stream_cfg_i.value = value
        dut.stream_active_i.value = sum(a << s for s, a in enumerate(self.config.active))
        dut.epoch_i.value = pack(EPOCH, {"frame": self.config.frame, "epoch": self.config.epoch,
                                         "period": self.config.period})
        switch_cfg = 0
        switch_frame = 0
        for stream in reversed(range(STREAMS)):
            switch = self.config.switch[stream]
            switch_cfg = (switch_cfg << width(SWITCH_CFG)) | pack(
                SWITCH_CFG, {"rate": switch["rate"], "interp": 3, "decim": 2, "coef_set": 5,
                             "gain": 0x1F000})
            switch_frame = (switch_frame << 16) | switch["frame"]
        dut.switch_cfg_i.value = switch_cfg
        dut.switch_frame_i.value = switch_frame
        dut.switch_armed_i.value = sum(sw["armed"] << s for s, sw in enumerate(self.config.switch))

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        dut.rst_ni.value = 0
        dut.desc_valid_i.value = 0
        dut.desc_i.value = 0
        dut.ins_ready_i.value = 0
        dut.ins_rsp_valid_i.value = 0
        dut.ins_rsp_i.value = 0
        dut.ret_ready_i.value = 0
        dut.switch_taken_i.value = 0
        self.drive_config()
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)
        cocotb.start_soon(self._run())

    def offer(self, port, desc, at=0):
        self.offers[port].append((at, desc))

    def message(self, stream, seq, lead, frame=None, index=0, count=100):
        """A descriptor whose first sample is lead cycles ahead of its arrival."""
        frame = self.config.frame + 2 if frame is None else frame
        arrival = (self.config.air(stream, frame, index) - lead) % (1 << 40)
        return {"stream": stream, "seq": seq, "arrival": arrival, "frame": frame, "index": index,
                "count": count, "packing": 0, "chain_head": random.randrange(8192),
                "chain_tail": random.randrange(8192), "chain_length": random.randrange(1, 25)}

    def _accept(self, desc):
        self.accepted += 1
        self.outstanding[desc["stream"]] += 1
        kind = self.config.time_class(desc)
        chain = tuple(desc[k] for k in CHAIN_FIELDS)
        if kind is None:
            self.expected_inserts.append(desc)
        else:
            self.expected[(desc["stream"], kind)] += 1
            self.expected_returns[chain] += 1

    async def _run(self):
        dut = self.dut
        driven = [None, None]
        offered_at = [0, 0]
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            if dut.class_valid_o.value == 1:
                stream = dut.class_stream_o.value.to_unsigned()
                kind = dut.class_o.value.to_unsigned()
                self.observed[(stream, kind)] += 1
                self.outstanding[stream] -= 1
                self._check(self.outstanding[stream] >= 0, f"class event for stream {stream} "
                            f"({CLASS_NAMES[kind]}) without a descriptor")
            busy = dut.busy_o.value.to_unsigned()
            for stream in range(STREAMS):
                self._check(bool(busy >> stream & 1) == (self.outstanding[stream] > 0),
                            f"busy of stream {stream} is {busy >> stream & 1} with "
                            f"{self.outstanding[stream]} descriptors inside")
            ready = dut.desc_ready_o.value.to_unsigned()
            fire = [driven[p] is not None and bool(ready >> p & 1) for p in range(2)]
            ins_fire = dut.ins_valid_o.value == 1 and dut.ins_ready_i.value == 1
            ins_req = unpack(INSERT_REQ, dut.ins_o.value.to_unsigned()) if ins_fire else None
            ret_fire = dut.ret_valid_o.value == 1 and dut.ret_ready_i.value == 1
            ret_chain = unpack(CHAIN_ONLY, dut.ret_chain_o.value.to_unsigned()) if ret_fire else None
            await RisingEdge(dut.clk_i)
            for port in range(2):
                if fire[port]:
                    self.max_wait = max(self.max_wait, self.cycle - offered_at[port])
                    self._accept(driven[port])
                    self.offers[port].popleft()
                    driven[port] = None
            if ins_req is not None:
                self._check(bool(self.expected_inserts), f"unexpected insert {ins_req}")
                if self.expected_inserts:
                    want = self.expected_inserts.popleft()
                    want_req = {k: want[k] for k in ["stream", "seq"] + BODY_FIELDS}
                    self._check(ins_req == want_req, f"insert {ins_req}, want {want_req}")
                    verdict = self.reorder.insert(want["stream"], want["seq"],
                                                  {k: want[k] for k in BODY_FIELDS})
                    kind = {VERDICT_INSERTED: ON_TIME, VERDICT_DUPLICATE: DUPLICATE}.get(verdict, OUTSIDE)
                    self.expected[(want["stream"], kind)] += 1
                    chain = tuple(want[k] for k in CHAIN_FIELDS)
                    if verdict != VERDICT_INSERTED:
                        self.expected_returns[chain] += 1
                    rsp = {"stream": want["stream"], "verdict": verdict,
                           **{k: want[k] for k in CHAIN_FIELDS}}
                    due = max([self.cycle + random.randrange(2, 7)]
                              + [d for d, _ in self.responses])
                    self.responses.append((due, rsp))
            if ret_chain is not None:
                self.observed_returns[tuple(ret_chain[k] for k in CHAIN_FIELDS)] += 1
            if self.responses and self.responses[0][0] <= self.cycle:
                dut.ins_rsp_valid_i.value = 1
                dut.ins_rsp_i.value = pack(INSERT_RSP, self.responses.popleft()[1])
            else:
                dut.ins_rsp_valid_i.value = 0
            dut.ins_ready_i.value = int(random.randrange(100) < self.ready_percent)
            dut.ret_ready_i.value = int(random.randrange(100) < self.ret_percent)
            for port in range(2):
                if driven[port] is None and self.offers[port] and self.offers[port][0][0] <= self.cycle:
                    driven[port] = self.offers[port][0][1]
                    offered_at[port] = self.cycle
            value = 0
            for port in (1, 0):
                value = (value << width(MSG_DESC)) | (pack(MSG_DESC, driven[port]) if driven[port] else 0)
            dut.desc_i.value = value
            dut.desc_valid_i.value = sum(int(driven[p] is not None) << p for p in range(2))

    async def take(self, stream):
        """switch_taken for one cycle while the arm and the old CFG still show, then the new CFG."""
        await FallingEdge(self.dut.clk_i)
        self.dut.switch_taken_i.value = 1 << stream
        await FallingEdge(self.dut.clk_i)
        self.dut.switch_taken_i.value = 0
        self.config.take(stream)
        self.drive_config()

    async def move_frames(self, frames):
        """FRAME_NOW one frame further every cycle, with the epoch."""
        for _ in range(frames):
            await FallingEdge(self.dut.clk_i)
            self.config.set_frame(self.config.frame + 1, self.config.epoch + self.config.period)
            self.drive_config()

    async def classify(self, cases, max_cycles=400):
        """Cases of (descriptor, class, other rate): the model must give the class and the other
        rate must not, then the window must agree with the model."""
        before = Counter(self.observed)
        want = Counter()
        for number, (desc, kind, other_rate) in enumerate(cases):
            own = self.config.time_class(desc)
            own = ON_TIME if own is None else own
            other = self.config.time_class(desc, other_rate)
            other = ON_TIME if other is None else other
            assert own == kind, f"case {number}: model gives {CLASS_NAMES[own]}, not {CLASS_NAMES[kind]}"
            assert other != kind, f"case {number}: rate {other_rate} gives the same class"
            want[(desc["stream"], kind)] += 1
            self.offer(number % 2, desc, at=self.cycle + 4 * number)
        await self.finish(max_cycles)
        got = Counter(self.observed)
        got.subtract(before)
        assert +got == want, f"classes {dict(+got)}, want {dict(want)}"

    async def finish(self, max_cycles):
        """Cycle watchdog, then every class and every returned chain against the model."""
        start = self.cycle
        while self.offers[0] or self.offers[1] or sum(self.outstanding) or self.responses \
                or sum(self.expected_returns.values()) != sum(self.observed_returns.values()):
            await RisingEdge(self.dut.clk_i)
            assert self.cycle - start < max_cycles, (
                f"watchdog: {len(self.offers[0]) + len(self.offers[1])} descriptors not taken, "
                f"{sum(self.outstanding)} not classed")
        for _ in range(10):
            await RisingEdge(self.dut.clk_i)
        assert self.errors == 0, f"{self.errors} mismatches"
        assert not self.expected_inserts, f"{len(self.expected_inserts)} inserts never sent"
        assert self.observed == self.expected, f"classes {dict(self.observed)}, want {dict(self.expected)}"
        assert self.observed_returns == self.expected_returns, "returned chains differ"


CHAIN_ONLY = [("chain_head", 13), ("chain_tail", 13), ("chain_length", 10)]


@cocotb.test()
async def class_boundaries(dut):
    """Each limit on both sides, the frame end, and the order of the rules."""
    bench = Bench(dut)
    await bench.start()
    config = bench.config
    stream = 3
    early, late = config.streams[stream]["early_limit"], config.streams[stream]["late_limit"]
    in_frame = config.samples_in_frame(stream)
    cases = [
        (bench.message(stream, 10, early), ON_TIME),
        (bench.message(stream, 11, early + 1), EARLY),
        (bench.message(stream, 12, late), ON_TIME),
        (bench.message(stream, 13, late - 1), LATE),
        (bench.message(stream, 14, late, index=in_frame - 100, count=100), ON_TIME),
        (bench.message(stream, 15, late, index=in_frame - 100, count=101), MISPLACED),
        (bench.message(stream, 16, early + 1, index=in_frame - 10, count=100), MISPLACED),
        (bench.message(stream, 17, -5_000_000), LATE),
        (bench.message(stream, 18, 10_000_000), EARLY),
        (bench.message(stream, 19, late, frame=config.frame - 3), ON_TIME),
    ]
    for number, (desc, _) in enumerate(cases):
        bench.offer(number % 2, desc, at=8 * number)
    await bench.finish(400)
    want = Counter((stream, kind) for _, kind in cases)
    assert bench.observed == want, f"{dict(bench.observed)}"


@cocotb.test()
async def wide_count_at_frame_end(dut):
    """Counts above 4,095 against the frame end, with chains of up to 543 cells."""
    bench = Bench(dut)
    await bench.start()
    config = bench.config
    stream = 3
    late = config.streams[stream]["late_limit"]
    in_frame = config.samples_in_frame(stream)
    cases = [
        (8191, in_frame - 8191, 543, ON_TIME),
        (8191, in_frame - 8190, 512, MISPLACED),
        (4096, in_frame - 4096, 257, ON_TIME),
        (4096, in_frame - 4095, 32, MISPLACED),
        (6000, 0, 376, ON_TIME),
    ]
    for number, (count, index, length, _) in enumerate(cases):
        desc = bench.message(stream, 20 + number, late + 100, index=index, count=count)
        desc["chain_length"] = length
        bench.offer(number % 2, desc, at=8 * number)
    await bench.finish(400)
    want = Counter((stream, kind) for *_, kind in cases)
    assert bench.observed == want, f"{dict(bench.observed)}"


@cocotb.test()
async def disabled_comes_first(dut):
    """A stopped stream classes everything disabled, misplaced and early ones too."""
    bench = Bench(dut)
    bench.config.active[5] = 0
    await bench.start()
    stream = 5
    early = bench.config.streams[stream]["early_limit"]
    bench.offer(0, bench.message(stream, 1, early + 10))
    bench.offer(1, bench.message(stream, 2, 3000, index=bench.config.samples_in_frame(stream)))
    bench.offer(0, bench.message(stream, 3, 3000), at=8)
    bench.offer(1, bench.message(6, 3, 3000), at=8)
    await bench.finish(200)
    assert bench.observed == Counter({(5, DISABLED): 3, (6, ON_TIME): 1}), dict(bench.observed)


@cocotb.test()
async def copies_on_both_ports(dut):
    """One message on both ports two cycles apart: one on time, one duplicate."""
    bench = Bench(dut)
    await bench.start()
    first = bench.message(2, 77, 4000)
    second = dict(first, chain_head=(first["chain_head"] + 1) % 8192)
    bench.offer(0, first, at=10)
    bench.offer(1, second, at=12)
    bench.offer(0, dict(first, chain_head=(first["chain_head"] + 2) % 8192), at=12)
    await bench.finish(200)
    assert bench.observed == Counter({(2, ON_TIME): 1, (2, DUPLICATE): 2}), dict(bench.observed)


@cocotb.test()
async def outside_and_slot_reuse(dut):
    """Anchoring leaves 27 slots behind, an old number in a reused slot is outside, a late copy late."""
    bench = Bench(dut)
    await bench.start()
    stream = 1
    for number, seq in enumerate([100, 73, 72, 136, 137, 36]):
        bench.offer(number % 2, bench.message(stream, seq, 5000), at=8 * number)
    late = bench.config.streams[stream]["late_limit"]
    bench.offer(0, bench.message(stream, 100, late - 1), at=60)
    await bench.finish(300)
    assert bench.observed == Counter({(1, ON_TIME): 3, (1, OUTSIDE): 3, (1, LATE): 1}), \
        dict(bench.observed)


@cocotb.test()
async def sustained_rate(dut):
    """Both ports at one descriptor every 8 cycles: no port waits for long."""
    bench = Bench(dut)
    await bench.start()
    seq = [0] * STREAMS
    for number in range(400):
        stream = random.randrange(STREAMS)
        seq[stream] = (seq[stream] + 1) % 256
        lead = random.choice([3000, 4000, 20_000, 100_000, 100])
        bench.offer(number % 2, bench.message(stream, seq[stream], lead), at=4 * number)
    await bench.finish(3000)
    dut._log.info(f"longest wait of a port {bench.max_wait} cycles")
    assert bench.max_wait <= 2, f"a port waited {bench.max_wait} cycles"


@cocotb.test()
async def random_traffic(dut):
    """Random classes, copies, stops and back pressure on inserts and returns."""
    bench = Bench(dut, ready_percent=60, ret_percent=50)
    await bench.start()
    seq = [random.randrange(256) for _ in range(STREAMS)]
    cycle = 0
    for block in range(6):
        for _ in range(60):
            stream = random.randrange(STREAMS)
            cfg = bench.config.streams[stream]
            seq[stream] = (seq[stream] + random.choice([1, 1, 1, 2, 40, 200])) % 256
            lead = random.choice([cfg["late_limit"] - 1, cfg["late_limit"], cfg["early_limit"],
                                  cfg["early_limit"] + 1, random.randrange(-10_000, 80_000)])
            index = random.choice([0, 1000, bench.config.samples_in_frame(stream) - 99])
            desc = bench.message(stream, seq[stream], lead, index=index, count=random.choice([99, 100]))
            port = random.randrange(2)
            cycle += random.randrange(1, 8)
            bench.offer(port, desc, at=cycle)
            if random.randrange(6) == 0:
                bench.offer(1 - port, dict(desc, chain_head=random.randrange(8192)), at=cycle + 2)
        await bench.finish(4000)
        bench.config.active = [int(random.randrange(5) > 0) for _ in range(STREAMS)]
        bench.drive_config()
    kinds = Counter(kind for (_, kind) in bench.observed.elements())
    dut._log.info(f"classes {[(CLASS_NAMES[k], n) for k, n in sorted(kinds.items())]}")
    assert all(kinds[k] > 0 for k in range(7)), kinds


def own_rate_cases(bench, stream, seq, frame_cases):
    """Descriptors from (frame, index, count, lead, class, other rate), lead in the frame's own rate."""
    cases = []
    for frame, index, count, lead, kind, other_rate in frame_cases:
        desc = bench.message(stream, seq, lead, frame=frame, index=index, count=count)
        cases.append((desc, kind, other_rate))
        seq += 1
    return cases, seq


@cocotb.test()
async def switch_frames_by_own_rate(dut):
    """Frames S - 1, S and S + 1 around an armed switch from 30.72 to 122.88 Msps, then the take."""
    bench = Bench(dut)
    await bench.start()
    config = bench.config
    stream = 2
    assert config.streams[stream]["rate"] == RATE_30M72
    early, late = config.streams[stream]["early_limit"], config.streams[stream]["late_limit"]
    switch = config.frame + 3
    config.arm(stream, switch, RATE_122M88)
    bench.drive_config()
    old_end = config.period >> 4
    new_end = config.period >> 2

    # 10,000 samples are 120,000 cycles apart at the two rates, more than the limits
    cases, seq = own_rate_cases(bench, stream, 30, [
        (switch - 1, 10_000, 100, late + 500, ON_TIME, RATE_122M88),
        (switch - 1, 10_000, 100, early + 500, EARLY, RATE_122M88),
        (switch - 1, old_end - 50, 100, late + 500, MISPLACED, RATE_122M88),
        (switch - 1, old_end - 100, 100, late + 500, ON_TIME, RATE_122M88),
        (switch, 10_000, 100, late + 500, ON_TIME, RATE_30M72),
        (switch, 10_000, 100, late - 500, LATE, RATE_30M72),
        (switch, 400_000, 100, late + 500, ON_TIME, RATE_30M72),
        (switch, new_end - 100, 100, late + 500, ON_TIME, RATE_30M72),
        (switch + 1, 10_000, 100, late + 500, ON_TIME, RATE_30M72),
        (switch + 1, 500_000, 100, early + 1, EARLY, RATE_30M72),
    ])
    await bench.classify(cases)

    # Taken at frame S: S - 1 keeps the old rate through the boundary
    config.set_frame(switch, config.epoch + 3 * config.period)
    bench.drive_config()
    await bench.take(stream)
    cases, seq = own_rate_cases(bench, stream, seq, [
        (switch - 1, 10_000, 100, late + 500, ON_TIME, RATE_122M88),
        (switch - 1, old_end - 50, 100, late + 500, MISPLACED, RATE_122M88),
        (switch - 2, 10_000, 100, early + 500, EARLY, RATE_122M88),
        (switch, 400_000, 100, late + 500, ON_TIME, RATE_30M72),
        (switch + 1, 10_000, 100, late - 500, LATE, RATE_30M72),
    ])
    await bench.classify(cases)

    # A stop drops the boundary, and S - 1 then takes CFG's rate
    config.set_active(stream, 0)
    bench.drive_config()
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    config.set_active(stream, 1)
    bench.drive_config()
    cases, seq = own_rate_cases(bench, stream, seq, [
        (switch - 1, old_end - 50, 100, late + 500, ON_TIME, RATE_30M72),
    ])
    await bench.classify(cases)


@cocotb.test()
async def switch_take_cycle(dut):
    """Messages of S - 1 and S offered on every cycle around the take all keep their frame's rate."""
    bench = Bench(dut)
    await bench.start()
    config = bench.config
    stream = 5
    config.streams[stream]["rate"] = RATE_122M88
    late = config.streams[stream]["late_limit"]
    switch = config.frame + 1
    config.arm(stream, switch, RATE_30M72)
    config.set_frame(switch, config.epoch + config.period)
    bench.drive_config()
    new_end = config.period >> 4

    # Frame S - 1 would be misplaced at the new rate, and frame S late at the old one
    for number in range(24):
        frame = switch - 1 if number % 2 else switch
        index = new_end + 100 if frame == switch - 1 else new_end - 200
        desc = bench.message(stream, 40 + number, late + 500, frame=frame, index=index, count=100)
        other_rate = RATE_30M72 if frame == switch - 1 else RATE_122M88
        assert config.time_class(desc, other_rate) in (MISPLACED, LATE)
        bench.offer(number % 2, desc, at=bench.cycle + 2 + number // 2)
    for _ in range(5):
        await RisingEdge(dut.clk_i)
    await bench.take(stream)
    await bench.finish(300)
    assert bench.observed == Counter({(stream, ON_TIME): 24}), dict(bench.observed)


@cocotb.test()
async def second_and_third_switch(dut):
    """Two boundaries kept: the oldest rate before the first, then a third switch drops it."""
    bench = Bench(dut)
    await bench.start()
    config = bench.config
    stream = 0
    config.streams[stream]["rate"] = RATE_30M72
    early, late = config.streams[stream]["early_limit"], config.streams[stream]["late_limit"]

    async def switch_at(ahead, rate):
        frame = (config.frame + ahead) % 65536
        config.arm(stream, frame, rate)
        bench.drive_config()
        await bench.move_frames(ahead)
        await bench.take(stream)
        return frame

    first = await switch_at(2, RATE_122M88)
    second = await switch_at(3, RATE_61M44)
    assert [b for b, _ in config.kept[stream]] == [first, second]
    cases, seq = own_rate_cases(bench, stream, 20, [
        # 30.72 before the first switch
        (first - 1, 10_000, 100, late + 500, ON_TIME, RATE_122M88),
        (first - 1, 10_000, 100, late + 500, ON_TIME, RATE_61M44),
        (first - 1, (config.period >> 4) - 50, 100, late + 500, MISPLACED, RATE_122M88),
        (first - 3, 10_000, 100, early + 500, EARLY, RATE_61M44),
        # 122.88 between the two
        (first + 1, 20_000, 100, late + 500, ON_TIME, RATE_61M44),
        (second - 1, 700_000, 100, late + 500, ON_TIME, RATE_61M44),
        # 61.44 from the second on
        (second, 20_000, 100, late + 500, ON_TIME, RATE_122M88),
        (second, (config.period >> 3) - 50, 100, late + 500, MISPLACED, RATE_122M88),
    ])
    await bench.classify(cases)

    third = await switch_at(2, RATE_30M72)
    assert [b for b, _ in config.kept[stream]] == [second, third]
    cases, seq = own_rate_cases(bench, stream, seq, [
        # Older than both kept boundaries: 122.88, no longer 30.72
        (first - 1, 700_000, 100, late + 500, ON_TIME, RATE_30M72),
        (first + 1, 20_000, 100, late + 500, ON_TIME, RATE_61M44),
        (second + 1, 20_000, 100, late + 500, ON_TIME, RATE_122M88),
        (third, 10_000, 100, late + 500, ON_TIME, RATE_61M44),
    ])
    await bench.classify(cases)


@cocotb.test()
async def boundary_expires(dut):
    """A boundary is dropped 16,384 frames behind FRAME_NOW and never wraps into the future."""
    bench = Bench(dut)
    bench.config.period = 2048
    bench.config.streams[1]["rate"] = RATE_30M72
    await bench.start()
    config = bench.config
    stream = 1
    late = config.streams[stream]["late_limit"]
    switch = config.frame + 2
    config.arm(stream, switch, RATE_122M88)
    bench.drive_config()
    await bench.move_frames(2)
    await bench.take(stream)

    # 200 samples fit a frame of 512 at 122.88 Msps but not one of 128 at 30.72
    def old_frame_case(seq, kind, other_rate):
        return own_rate_cases(bench, stream, seq, [(switch - 1, 200, 10, late + 500, kind, other_rate)])[0]

    await bench.move_frames(16_383)
    assert (config.frame - switch) % 65536 == 16_383 and config.kept[stream]
    await bench.classify(old_frame_case(10, MISPLACED, RATE_122M88))
    await bench.move_frames(1)
    assert not config.kept[stream]
    await bench.classify(old_frame_case(11, ON_TIME, RATE_30M72))

    # Past 32,768 frames a kept boundary would lie ahead of every current frame
    await bench.move_frames(32_768 - 16_384 + 5)
    cases, _ = own_rate_cases(bench, stream, 12, [
        (config.frame, 200, 10, late + 500, ON_TIME, RATE_30M72),
        (config.frame + 1, 200, 10, late + 500, ON_TIME, RATE_30M72),
    ])
    await bench.classify(cases)
