"""SECDED decoder against a code built from the specification's column table."""
import random
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, with_timeout

DATA_BITS = 128
CHECK_BITS = 9
CODE_BITS = DATA_BITS + CHECK_BITS
LATENCY = 2
SPEC = Path(__file__).resolve().parents[3] / "doc" / "interface.rst"
TABLE_TITLE = "Column of data bit i"


def spec_columns():
    """Data columns read from the list table under "Payload buffer protection"."""
    text = SPEC.read_text()
    start = text.index(TABLE_TITLE)
    columns = {}
    row_base = None
    for line in text[start:].splitlines()[1:]:
        if line and not line.startswith(" "):
            break
        row = re.match(r"\s+\* - (\d+)$", line)
        entry = re.match(r"\s+- 0x([0-9A-Fa-f]+)$", line)
        if row:
            row_base = int(row.group(1))
            offset = 0
        elif entry and row_base is not None:
            columns[row_base + offset] = int(entry.group(1), 16)
            offset += 1
    assert sorted(columns) == list(range(DATA_BITS)), "column table incomplete"
    return [columns[i] for i in range(DATA_BITS)]


class Code:
    """Hsiao code from the column table: check bit r is the parity of the data bits whose column has bit r."""

    def __init__(self, columns):
        self.rows = [sum(1 << i for i, column in enumerate(columns) if column >> r & 1)
                     for r in range(CHECK_BITS)]
        self.position = {column: i for i, column in enumerate(columns)}
        for r in range(CHECK_BITS):
            self.position[1 << r] = DATA_BITS + r
        assert len(self.position) == CODE_BITS, "columns not distinct"

    def check(self, data):
        return sum((bin(data & mask).count("1") & 1) << r for r, mask in enumerate(self.rows))

    def encode(self, data):
        return self.check(data) << DATA_BITS | data

    def decode(self, code):
        """(data, corrected, uncorrectable, syndrome) as the specification's outcome table gives them."""
        data = code & ((1 << DATA_BITS) - 1)
        syndrome = (code >> DATA_BITS) ^ self.check(data)
        if syndrome == 0:
            return data, False, False, 0
        if syndrome in self.position:
            fixed = code ^ (1 << self.position[syndrome])
            return fixed & ((1 << DATA_BITS) - 1), True, False, syndrome
        return data, False, True, syndrome


class DecodeBench:
    def __init__(self, dut, code):
        self.dut = dut
        self.code = code
        self.sent = []
        self.checked = 0
        self.outcomes = {"clean": 0, "corrected": 0, "uncorrectable": 0}
        self.errors = []

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.valid_i.value = 0
        dut.code_i.value = 0
        cocotb.start_soon(Clock(dut.clk_i, 1666, unit="ps").start())
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        """Every cycle: valid_o must match the input of two cycles before, and its result the model."""
        dut = self.dut
        # The word sampled at one edge is shown after the next
        history = [None] * (LATENCY - 1)
        while True:
            await RisingEdge(dut.clk_i)
            history.append(self.sent.pop(0) if self.sent else None)
            due = history.pop(0)
            await ReadOnly()
            valid = dut.valid_o.value
            if not valid.is_resolvable:
                self.errors.append(f"valid_o is {valid}")
                continue
            if int(valid) != int(due is not None):
                self.errors.append(f"valid_o {int(valid)} where {int(due is not None)} was due")
                continue
            if due is None:
                continue
            data, corrected, uncorrectable, syndrome = self.code.decode(due)
            got = (int(dut.data_o.value), bool(int(dut.corrected_o.value)),
                   bool(int(dut.uncorrectable_o.value)), int(dut.syndrome_o.value))
            if uncorrectable:
                # The data of an uncorrectable word is not specified
                got = (data,) + got[1:]
            if got != (data, corrected, uncorrectable, syndrome):
                self.errors.append(f"code {due:#037x}: got {got[1:]}, expected "
                                   f"{(corrected, uncorrectable, syndrome)}, data "
                                   f"{'right' if got[0] == data else 'wrong'}")
            self.checked += 1
            kind = "uncorrectable" if uncorrectable else "corrected" if corrected else "clean"
            self.outcomes[kind] += 1

    async def drive(self, words, gap_chance=0.0, rng=None):
        """One code word per cycle, with an idle cycle before each at gap_chance."""
        dut = self.dut
        for code in words:
            while rng is not None and rng.random() < gap_chance:
                await FallingEdge(dut.clk_i)
                dut.valid_i.value = 0
                dut.code_i.value = rng.getrandbits(CODE_BITS)
                self.sent.append(None)
            await FallingEdge(dut.clk_i)
            dut.valid_i.value = 1
            dut.code_i.value = code
            self.sent.append(code)
        await FallingEdge(dut.clk_i)
        dut.valid_i.value = 0
        self.sent.append(None)
        await ClockCycles(dut.clk_i, LATENCY + 2)

    def finish(self, minimum):
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[:3]}"
        assert self.checked >= minimum, f"only {self.checked} results were checked"


async def bench_for(dut):
    bench = DecodeBench(dut, Code(spec_columns()))
    await bench.start()
    return bench


@cocotb.test()
async def single_flips(dut):
    """Every one of the 137 single flips of several random words, back to back."""
    bench = await bench_for(dut)
    rng = random.Random(int(cocotb.RANDOM_SEED))
    data_words = [0, (1 << DATA_BITS) - 1] + [rng.getrandbits(DATA_BITS) for _ in range(6)]
    words = []
    for data in data_words:
        code = bench.code.encode(data)
        words += [code ^ (1 << bit) for bit in range(CODE_BITS)]
    await with_timeout(bench.drive(words), 100, "us")
    bench.finish(len(words))
    assert bench.outcomes["corrected"] == len(words), f"outcomes {bench.outcomes}"


@cocotb.test()
async def double_flips(dut):
    """Random pairs of distinct flipped bits, every one uncorrectable."""
    bench = await bench_for(dut)
    rng = random.Random(int(cocotb.RANDOM_SEED) + 1)
    words = []
    for _ in range(4000):
        bit_a, bit_b = rng.sample(range(CODE_BITS), 2)
        words.append(bench.code.encode(rng.getrandbits(DATA_BITS)) ^ (1 << bit_a) ^ (1 << bit_b))
    await with_timeout(bench.drive(words, 0.2, rng), 200, "us")
    bench.finish(len(words))
    assert bench.outcomes["uncorrectable"] == len(words), f"outcomes {bench.outcomes}"


@cocotb.test()
async def clean_words(dut):
    """Random words without flips come back as written with neither flag."""
    bench = await bench_for(dut)
    rng = random.Random(int(cocotb.RANDOM_SEED) + 2)
    words = [bench.code.encode(rng.getrandbits(DATA_BITS)) for _ in range(1000)]
    await with_timeout(bench.drive(words, 0.3, rng), 100, "us")
    bench.finish(len(words))
    assert bench.outcomes["clean"] == len(words), f"outcomes {bench.outcomes}"


@cocotb.test()
async def latency(dut):
    """A lone word appears on valid_o exactly two cycles after valid_i, and nothing else does."""
    bench = await bench_for(dut)
    code = bench.code.encode(0x0123456789ABCDEF_FEDCBA9876543210) ^ (1 << 77)
    await FallingEdge(dut.clk_i)
    dut.valid_i.value = 1
    dut.code_i.value = code
    seen = []
    for cycle in range(1, 6):
        await FallingEdge(dut.clk_i)
        dut.valid_i.value = 0
        dut.code_i.value = 0
        seen.append(int(dut.valid_o.value))
        if int(dut.valid_o.value):
            assert int(dut.data_o.value) == 0x0123456789ABCDEF_FEDCBA9876543210
            assert int(dut.corrected_o.value) == 1
    assert seen == [0, 1, 0, 0, 0], f"valid_o per cycle after the input: {seen}"


@cocotb.test()
async def random_stream(dut):
    """A random mix of clean, single and double flips and arbitrary code words, with gaps."""
    bench = await bench_for(dut)
    rng = random.Random(int(cocotb.RANDOM_SEED) + 3)
    words = []
    for _ in range(3000):
        code = bench.code.encode(rng.getrandbits(DATA_BITS))
        roll = rng.random()
        if roll < 0.3:
            code ^= 1 << rng.randrange(CODE_BITS)
        elif roll < 0.6:
            bit_a, bit_b = rng.sample(range(CODE_BITS), 2)
            code ^= 1 << bit_a | 1 << bit_b
        elif roll < 0.8:
            code = rng.getrandbits(CODE_BITS)
        words.append(code)
    await with_timeout(bench.drive(words, 0.25, rng), 200, "us")
    bench.finish(len(words))
    assert min(bench.outcomes.values()) > 300, f"outcomes {bench.outcomes}"
