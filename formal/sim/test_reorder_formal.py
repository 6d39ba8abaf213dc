"""Random inserts and decides through the reorder harness with its assertions on."""
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, with_timeout

STREAMS = 8
BODY = [("frame", 16), ("index", 24), ("count", 13), ("packing", 2),
        ("chain_head", 13), ("chain_tail", 13), ("chain_length", 10)]
INSERT_REQ = [("stream", 3), ("seq", 8)] + BODY
INSERT_RSP = [("stream", 3), ("verdict", 2), ("chain_head", 13), ("chain_tail", 13), ("chain_length", 10)]
DECIDE_REQ = [("stream", 3), ("frame", 16), ("index", 24), ("ready_count", 24), ("stopping", 1)]
DECIDE_RSP = [("stream", 3), ("outcome", 2), ("zero_count", 24)] + BODY + [("empty", 1)]


def pack(layout, fields):
    value = 0
    for name, width in layout:
        value = (value << width) | fields.get(name, 0)
    return value


def unpack(layout, value):
    fields = {}
    for name, width in reversed(layout):
        fields[name] = value & ((1 << width) - 1)
        value >>= width
    return fields


class ReorderBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.insert_chance = 0.5
        self.decide_chance = 0.5
        self.stop_chance = 0.02
        self.base = [self.rng.randrange(256) for _ in range(STREAMS)]
        self.frame = [self.rng.randrange(4) for _ in range(STREAMS)]
        self.insert = None
        self.decide = None
        self.insert_expected = deque()
        self.decide_expected = deque()
        self.responses = 0
        self.freed = 0
        self.errors = []

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.tracked_stream_i.value = self.rng.randrange(STREAMS)
        dut.tracked_slot_i.value = self.rng.randrange(64)
        dut.ins_valid_i.value = 0
        dut.ins_i.value = 0
        dut.dec_valid_i.value = 0
        dut.dec_i.value = 0
        dut.ram_rdata_i.value = 0
        cocotb.start_soon(Clock(dut.clk_i, 1666, unit="ps").start())
        await ClockCycles(dut.clk_i, 4)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def new_insert(self):
        stream = self.rng.randrange(STREAMS)
        seq = (self.base[stream] + self.rng.randrange(-8, 40)) & 0xFF
        head = self.rng.randrange(8192)
        fields = {"stream": stream, "seq": seq, "frame": self.frame[stream],
                  "index": self.rng.randrange(0, 4096, 64), "count": 64,
                  "chain_head": head, "chain_tail": self.rng.randrange(8192),
                  "chain_length": self.rng.randrange(1, 25)}
        return fields

    def new_decide(self):
        stream = self.rng.randrange(STREAMS)
        fields = {"stream": stream, "frame": self.frame[stream] + self.rng.randrange(-1, 2) & 0xFFFF,
                  "index": self.rng.randrange(0, 4096, 64), "ready_count": self.rng.randrange(1, 200),
                  "stopping": int(self.rng.random() < self.stop_chance)}
        if self.rng.random() < 0.05:
            self.base[stream] = (self.base[stream] + 1) & 0xFF
        return fields

    async def run(self, cycles):
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
            if self.insert is None and self.rng.random() < self.insert_chance:
                self.insert = self.new_insert()
            if self.decide is None and self.rng.random() < self.decide_chance:
                self.decide = self.new_decide()
            dut.ins_valid_i.value = int(self.insert is not None)
            dut.ins_i.value = pack(INSERT_REQ, self.insert or {})
            dut.dec_valid_i.value = int(self.decide is not None)
            dut.dec_i.value = pack(DECIDE_REQ, self.decide or {})
            await ReadOnly()
            self.check_responses()
            if self.insert is not None and int(dut.ins_ready_o.value):
                self.insert_expected.append(self.insert)
                self.insert = None
            if self.decide is not None and int(dut.dec_ready_o.value):
                self.decide_expected.append(self.decide)
                self.decide = None
        assert not self.errors, self.errors[:5]

    def check_responses(self):
        dut = self.dut
        if int(dut.ins_rsp_valid_o.value):
            got = unpack(INSERT_RSP, int(dut.ins_rsp_o.value))
            want = self.insert_expected.popleft() if self.insert_expected else None
            if want is None or any(got[k] != want[k] for k in ("stream", "chain_head", "chain_tail", "chain_length")):
                self.errors.append(f"insert response {got} for request {want}")
            self.responses += 1
        if int(dut.dec_rsp_valid_o.value):
            got = unpack(DECIDE_RSP, int(dut.dec_rsp_o.value))
            want = self.decide_expected.popleft() if self.decide_expected else None
            if want is None or got["stream"] != want["stream"]:
                self.errors.append(f"decide response {got} for request {want}")
            self.freed += int(got["outcome"] in (1, 3))
            self.responses += 1


@cocotb.test()
async def random_operations(dut):
    """Inserts and decides on all streams, with bursts of each."""
    bench = ReorderBench(dut, int(cocotb.RANDOM_SEED))
    await bench.start()
    for insert_chance, decide_chance in [(0.9, 0.1), (0.5, 0.5), (0.1, 0.9), (1.0, 1.0)]:
        bench.insert_chance = insert_chance
        bench.decide_chance = decide_chance
        await with_timeout(bench.run(2000), 1, "ms")
    bench.insert_chance = bench.decide_chance = 0.0
    await with_timeout(bench.run(20), 1, "ms")
    assert not bench.insert_expected and not bench.decide_expected
    dut._log.info("%d responses checked, %d messages released or discarded", bench.responses, bench.freed)
    assert bench.responses > 4000
    assert bench.freed > 100
