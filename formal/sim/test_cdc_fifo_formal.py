"""Random traffic through the sample FIFO harness with its assertions on."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer, with_timeout

DEPTH = 4
NUMBER_MASK = (1 << 4) - 1


class FifoBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.write_chance = 0.5
        self.read_chance = 0.5
        self.flush_chance = 0.0
        self.writing = True
        self.written = 0
        self.read = []
        self.flushed_since_read = False
        self.errors = []

    async def start(self, write_period, read_period):
        dut = self.dut
        dut.rst_wr_ni.value = 0
        dut.rst_rd_ni.value = 0
        dut.wr_valid_i.value = 0
        dut.flush_i.value = 0
        dut.rd_ready_i.value = 0
        cocotb.start_soon(Clock(dut.clk_wr_i, write_period, unit="ps").start())
        await Timer(self.rng.randrange(1, read_period), unit="ps")
        cocotb.start_soon(Clock(dut.clk_rd_i, read_period, unit="ps").start())
        await ClockCycles(dut.clk_rd_i, 3)
        dut.rst_wr_ni.value = 1
        dut.rst_rd_ni.value = 1
        cocotb.start_soon(self.writer())
        cocotb.start_soon(self.reader())
        cocotb.start_soon(self.monitor())

    async def writer(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_wr_i)
            free = int(dut.free_o.value)
            write = self.writing and free != 0 and self.rng.random() < self.write_chance
            dut.wr_valid_i.value = int(write)
            if write:
                self.written += 1

    async def reader(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_rd_i)
            dut.rd_ready_i.value = int(self.rng.random() < self.read_chance)
            dut.flush_i.value = int(self.rng.random() < self.flush_chance)

    async def monitor(self):
        dut = self.dut
        expected = 0
        while True:
            await RisingEdge(dut.clk_rd_i)
            if int(dut.flush_i.value):
                self.flushed_since_read = True
            elif int(dut.rd_valid_o.value) and int(dut.rd_ready_i.value):
                number = int(dut.rd_number_o.value)
                if self.flushed_since_read:
                    gap = (number - expected) & NUMBER_MASK
                    if gap > 2 * DEPTH:
                        self.errors.append(f"word {number} after a flush, expected {expected} or later")
                elif number != expected:
                    self.errors.append(f"word {number} read, expected {expected}")
                self.read.append(number)
                expected = (number + 1) & NUMBER_MASK
                self.flushed_since_read = False

    async def drain(self):
        self.writing = False
        self.flush_chance = 0.0
        self.read_chance = 1.0
        await ClockCycles(self.dut.clk_rd_i, 40)


async def traffic(dut, write_period, read_period, seed):
    bench = FifoBench(dut, seed)
    await bench.start(write_period, read_period)
    for write_chance, read_chance, flush_chance in [(0.9, 0.3, 0.0), (0.3, 0.9, 0.0),
                                                    (0.7, 0.7, 0.02), (1.0, 1.0, 0.0)]:
        bench.write_chance = write_chance
        bench.read_chance = read_chance
        bench.flush_chance = flush_chance
        await with_timeout(ClockCycles(dut.clk_rd_i, 3000), 100, "us")
    await with_timeout(bench.drain(), 10, "us")
    assert not bench.errors, bench.errors[:5]
    assert len(bench.read) > 3000
    assert bench.read[-1] == (bench.written - 1) & NUMBER_MASK
    dut._log.info("%d words written, %d read", bench.written, len(bench.read))


@cocotb.test()
async def packet_clock_faster(dut):
    """Writer at the packet clock, reader at the radio clock."""
    await traffic(dut, 1666, 2034, int(cocotb.RANDOM_SEED))


@cocotb.test()
async def read_clock_faster(dut):
    """Reader clock faster than the writer clock."""
    await traffic(dut, 2500, 1402, int(cocotb.RANDOM_SEED) + 1)
