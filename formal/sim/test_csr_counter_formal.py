"""Random events and reads through the counter harness with its assertions on."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, with_timeout

STREAMS = 8
PORTS = 2
STREAM_COUNTERS = 16
OUTCOMES = 7
GLOBAL_COUNTERS = 2
COUNT_ZERO = 7
COUNT_ECC_ZEROED = 12
CELL_WORDS = 4
LANES = 4
INDEX_MAX = (1 << 24) - 1


class CounterBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.event_chance = 0.5
        self.large_zero_chance = 0.5
        self.zero_stream = None
        self.tracked = None
        self.select = (0, 0, 0, 0)
        self.held = 0
        self.tracked_reads = 0
        self.latched_reads = 0
        self.carried_reads = 0
        self.moved_latch_reads = 0

    def random_counter(self):
        choice = self.rng.random()
        if choice < 0.7:
            return (0, 0, self.rng.randrange(STREAMS), self.rng.randrange(STREAM_COUNTERS))
        if choice < 0.85:
            return (0, 1, self.rng.randrange(PORTS), self.rng.randrange(OUTCOMES))
        # The register block sets the port bit on a global select, but the unit ignores it
        return (1, self.rng.getrandbits(1), self.rng.randrange(STREAMS),
                self.rng.randrange(GLOBAL_COUNTERS))

    async def start(self, tracked):
        dut = self.dut
        self.tracked = tracked
        dut.rst_ni.value = 0
        dut.tracked_global_i.value = tracked[0]
        dut.tracked_port_i.value = tracked[1]
        dut.tracked_group_i.value = tracked[2]
        dut.tracked_index_i.value = tracked[3]
        self.drive_events(quiet=True)
        self.drive_read(False)
        cocotb.start_soon(Clock(dut.clk_i, 1666, unit="ps").start())
        await ClockCycles(dut.clk_i, 4)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def drive_events(self, quiet=False):
        dut = self.dut
        rng = self.rng
        chance = 0.0 if quiet else self.event_chance
        dut.class_valid_i.value = int(rng.random() < chance)
        dut.class_stream_i.value = rng.randrange(STREAMS)
        dut.class_i.value = rng.randrange(7)
        dut.zero_valid_i.value = int(rng.random() < chance)
        if self.zero_stream is not None and rng.random() < 0.5:
            dut.zero_stream_i.value = self.zero_stream
        else:
            dut.zero_stream_i.value = rng.randrange(STREAMS)
        large = rng.random() < self.large_zero_chance
        dut.zero_count_i.value = rng.randint(INDEX_MAX - 255, INDEX_MAX) if large else rng.randint(1, 300)
        dut.discard_valid_i.value = int(rng.random() < chance)
        dut.discard_stream_i.value = rng.randrange(STREAMS)
        dut.radio_event_i.value = rng.getrandbits(32) if rng.random() < chance else 0
        dut.rx_outcome_valid_i.value = rng.getrandbits(2) if rng.random() < chance else 0
        dut.rx_outcome_i.value = rng.randrange(OUTCOMES) | rng.randrange(OUTCOMES) << 3

        # Word counts keep to the four words of a cell between them
        if rng.random() < chance:
            corrected = rng.randint(0, CELL_WORDS)
            uncorrectable = rng.randint(0, CELL_WORDS - corrected)
            if rng.random() < 0.5:
                corrected, uncorrectable = uncorrectable, corrected
        else:
            corrected = uncorrectable = 0
        dut.ecc_corrected_i.value = corrected
        dut.ecc_uncorrectable_i.value = uncorrectable
        dut.ecc_zeroed_valid_i.value = int(rng.random() < chance)
        dut.ecc_zeroed_stream_i.value = rng.randrange(STREAMS)
        dut.ecc_zeroed_count_i.value = rng.randint(1, LANES)
        dut.reasm_event_valid_i.value = int(rng.random() < chance)
        dut.reasm_event_stream_i.value = rng.randrange(STREAMS)
        dut.reasm_event_i.value = rng.randint(1, 3)

    def drive_read(self, latch):
        dut = self.dut
        global_select, port, group, index = self.select
        dut.read_global_i.value = global_select
        dut.read_port_i.value = port
        dut.read_group_i.value = group
        dut.read_index_i.value = index
        dut.read_latch_i.value = int(latch)

    async def run(self, cycles):
        dut = self.dut
        rng = self.rng
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
            self.drive_events()
            # A select is held for a few cycles, as the register block holds its address, and
            # may end in a latch once it has been held for two cycles
            if self.held >= 3 or (self.held >= 1 and rng.random() < 0.3):
                self.select = self.tracked if rng.random() < 0.6 else self.random_counter()
                self.held = 0
            else:
                self.held += 1
            self.drive_read(self.held >= 2 and rng.random() < 0.4)
            await ReadOnly()
            if int(dut.read_tracked.value):
                self.tracked_reads += 1
                self.carried_reads += int(dut.tracked_carry.value)
            if int(dut.latched_q.value) and self.select == self.tracked:
                self.latched_reads += 1
                latched = int(dut.latched_value_q.value) >> 32
                live = int(dut.reference_q.value) >> 32
                self.moved_latch_reads += int(latched != live)


@cocotb.test()
async def random_counts(dut):
    """A sample counter whose lower half carries every few events and whose high word moves."""
    seed = int(cocotb.RANDOM_SEED)
    rng = random.Random(seed)
    tracked = (0, 0, rng.randrange(STREAMS), COUNT_ZERO)
    bench = CounterBench(dut, seed)
    bench.zero_stream = tracked[2]
    await bench.start(tracked)
    bench.event_chance = 0.9
    await with_timeout(bench.run(6000), 10, "ms")
    dut._log.info("%d tracked reads, %d with the carry pending, %d latched, %d after the high word moved",
                  bench.tracked_reads, bench.carried_reads, bench.latched_reads,
                  bench.moved_latch_reads)
    assert bench.tracked_reads > 500
    assert bench.carried_reads > 50
    assert bench.latched_reads > 500
    assert bench.moved_latch_reads > 0


@cocotb.test()
async def random_event_counter(dut):
    """A random counter, tracked through reads and latches of any counter."""
    seed = int(cocotb.RANDOM_SEED) + 1
    bench = CounterBench(dut, seed)
    await bench.start(bench.random_counter())
    await with_timeout(bench.run(4000), 10, "ms")
    dut._log.info("tracked %s: %d reads, %d latched", bench.tracked, bench.tracked_reads,
                  bench.latched_reads)
    assert bench.tracked_reads > 300
    assert bench.latched_reads > 100


@cocotb.test()
async def random_word_counter(dut):
    """CORRECTED or UNCORRECTABLE, adding up to four words a cycle."""
    seed = int(cocotb.RANDOM_SEED) + 2
    rng = random.Random(seed)
    bench = CounterBench(dut, seed)
    await bench.start((1, rng.getrandbits(1), rng.randrange(STREAMS), rng.randrange(GLOBAL_COUNTERS)))
    await with_timeout(bench.run(3000), 10, "ms")
    total = int(dut.reference_q.value)
    dut._log.info("tracked %s: %d reads, %d latched, count %d", bench.tracked, bench.tracked_reads,
                  bench.latched_reads, total)
    assert bench.tracked_reads > 300
    assert bench.latched_reads > 100
    assert total > 1500


@cocotb.test()
async def random_zeroed_counter(dut):
    """ECC_ZEROED of one stream, adding one to four samples an event."""
    seed = int(cocotb.RANDOM_SEED) + 3
    rng = random.Random(seed)
    bench = CounterBench(dut, seed)
    await bench.start((0, 0, rng.randrange(STREAMS), COUNT_ECC_ZEROED))
    await with_timeout(bench.run(3000), 10, "ms")
    total = int(dut.reference_q.value)
    dut._log.info("tracked %s: %d reads, %d latched, count %d", bench.tracked, bench.tracked_reads,
                  bench.latched_reads, total)
    assert bench.tracked_reads > 300
    assert bench.latched_reads > 100
    assert total > 200
