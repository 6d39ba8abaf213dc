"""Random words and flips through the code word harness with its assertions on."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, with_timeout

DATA_BITS = 128
CODE_BITS = 137


class EccBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.valid_chance = 0.8
        self.flip_weights = (1, 1, 1)
        self.outcomes = {"clean": 0, "corrected": 0, "uncorrectable": 0}
        self.corrected_check = 0
        self.sent = [0, 0]

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        self.drive(False)
        cocotb.start_soon(Clock(dut.clk_i, 1666, unit="ps").start())
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def drive(self, valid):
        dut = self.dut
        rng = self.rng
        flips = rng.choices((0, 1, 2), weights=self.flip_weights)[0]
        bit_a, bit_b = rng.sample(range(CODE_BITS), 2)
        dut.valid_i.value = int(valid)
        dut.data_i.value = rng.getrandbits(DATA_BITS)
        dut.flips_i.value = flips
        dut.bit_a_i.value = bit_a
        dut.bit_b_i.value = bit_b
        return flips == 1 and bit_a >= DATA_BITS

    async def run(self, cycles):
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
            self.sent.append(self.drive(self.rng.random() < self.valid_chance))
            check_flipped = self.sent.pop(0)
            await ReadOnly()
            if int(dut.valid_o.value):
                corrected = int(dut.corrected_o.value)
                uncorrectable = int(dut.uncorrectable_o.value)
                kind = "uncorrectable" if uncorrectable else "corrected" if corrected else "clean"
                self.outcomes[kind] += 1
                self.corrected_check += int(corrected and check_flipped)


@cocotb.test()
async def random_flips(dut):
    """Clean words, single and double flips in even shares, mostly back to back."""
    bench = EccBench(dut, int(cocotb.RANDOM_SEED))
    await bench.start()
    await with_timeout(bench.run(6000), 20, "ms")
    dut._log.info("outcomes %s, %d corrected check bits", bench.outcomes, bench.corrected_check)
    assert min(bench.outcomes.values()) > 1000, f"outcomes {bench.outcomes}"
    assert bench.corrected_check > 20


@cocotb.test()
async def sparse_words(dut):
    """Single flips with gaps between words, so the pipeline drains and refills."""
    bench = EccBench(dut, int(cocotb.RANDOM_SEED) + 1)
    bench.valid_chance = 0.3
    bench.flip_weights = (1, 4, 1)
    await bench.start()
    await with_timeout(bench.run(3000), 20, "ms")
    dut._log.info("outcomes %s", bench.outcomes)
    assert bench.outcomes["corrected"] > 400, f"outcomes {bench.outcomes}"
