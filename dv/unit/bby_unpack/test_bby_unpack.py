"""Unpack unit tests with the cell buffer and sample FIFOs modelled in the testbench."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from packing_model import (PACK_16BIT, PACK_BFP9, PACK_BFP12, decode, encode, message_bytes)

NUM_STREAMS = 8
LANES = 4
CELL_BYTES = 64
CELL_COUNT = 8192
FIFO_WORDS = 16
RUN_DATA = 0
RUN_ZERO = 1
WATCHDOG_CYCLES = 2000


def pack_fields(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack_fields(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


CHAIN = (("head", 13), ("tail", 13), ("length", 5))
RUN_CMD = (("kind", 1), ("sof", 1), ("count", 12), ("packing", 2), ("chain", 31))


def word_lanes(word):
    """(I, Q, sof) of the four lanes of a sample_word_t, lane 0 first."""
    lanes = []
    for lane in range(LANES):
        q = (word >> (16 * lane)) & 0xFFFF
        i = (word >> (64 + 16 * lane)) & 0xFFFF
        sof = (word >> (128 + lane)) & 1
        lanes.append((i - (1 << 16) if i >> 15 else i, q - (1 << 16) if q >> 15 else q, sof))
    return lanes


class Command:
    def __init__(self, kind, sof, count, packing=0, cells=None, samples=None):
        self.kind = kind
        self.sof = sof
        self.count = count
        self.packing = packing
        self.cells = cells or []
        self.samples = samples
        self.read = 0

    def chain(self):
        if not self.cells:
            return {"head": 0, "tail": 0, "length": 0}
        return {"head": self.cells[0], "tail": self.cells[-1], "length": len(self.cells) & 31}

    def word(self):
        return pack_fields(RUN_CMD, {"kind": self.kind, "sof": self.sof, "count": self.count,
                                     "packing": self.packing,
                                     "chain": pack_fields(CHAIN, self.chain())})


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed * 7919 + int(cocotb.RANDOM_SEED))
        self.cells = {}
        self.free_cells = list(range(CELL_COUNT))
        self.rng.shuffle(self.free_cells)
        self.plans = [[] for _ in range(NUM_STREAMS)]
        self.active = [[] for _ in range(NUM_STREAMS)]
        self.expected = [[] for _ in range(NUM_STREAMS)]
        self.fifo = [0] * NUM_STREAMS
        self.fifo_rate = [1.0] * NUM_STREAMS
        self.reads = []
        self.read_latency = (1, 16)
        self.read_ready_rate = 0.8
        self.ret_ready_rate = 0.7
        self.cmd_rate = 1.0
        self.drop = [0] * NUM_STREAMS
        self.drop_seen = [0] * NUM_STREAMS
        self.drop_pushes = [0] * NUM_STREAMS
        self.owner = {}
        self.cycle = 0
        self.last_progress = 0
        self.words = [0] * NUM_STREAMS
        self.returns = 0
        self.underflow = [0] * NUM_STREAMS
        self.starve_check = False

    def check(self, condition, message):
        assert condition, f"cycle {self.cycle}: {message}"

    # Messages and runs
    def data_command(self, stream, packing, count, sof=0):
        payload = encode(self.rng, packing, count)
        self.check(len(payload) == message_bytes(packing, count), "encoder length")
        samples = decode(packing, payload, count)
        padded = payload + bytes(self.rng.randrange(256) for _ in range(-len(payload) % CELL_BYTES))
        cells = []
        for offset in range(0, len(padded), CELL_BYTES):
            cell = self.free_cells.pop()
            cells.append(cell)
            self.cells[cell] = [padded[offset:offset + CELL_BYTES], self.rng.randrange(CELL_COUNT)]
        for cell, following in zip(cells, cells[1:]):
            self.cells[cell][1] = following
        command = Command(RUN_DATA, sof, count, packing, cells, samples)
        self.plans[stream].append(command)
        return command

    def zero_command(self, stream, count, sof=0):
        command = Command(RUN_ZERO, sof, count, samples=[(0, 0)] * count)
        self.plans[stream].append(command)
        return command

    def random_commands(self, stream, number, packings=(0, 1, 2), zero_rate=0.3):
        for _ in range(number):
            sof = int(self.rng.random() < 0.2)
            if self.rng.random() < zero_rate:
                count = self.rng.choice([1, 2, 3, self.rng.randrange(1, 64),
                                         self.rng.randrange(1, 1025)])
                self.zero_command(stream, count, sof)
                continue
            packing = self.rng.choice(packings)
            if packing == PACK_16BIT:
                count = self.rng.choice([369, 1, 2, 3, self.rng.randrange(1, 370)])
            elif packing == PACK_BFP9:
                count = 12 * self.rng.randrange(1, 53)
            else:
                count = 12 * self.rng.randrange(1, 40)
            self.data_command(stream, packing, count, sof)

    def pending_samples(self, stream):
        return len(self.expected[stream])

    def outstanding(self):
        return any(self.plans[s] or self.active[s] or len(self.expected[s]) >= LANES
                   for s in range(NUM_STREAMS))

    # One cycle, sampled and driven at the falling edge
    def step(self):
        dut = self.dut
        room = int(dut.cmd_room_o.value)
        idle = int(dut.idle_o.value)
        rd_valid = int(dut.rd_req_valid_o.value)
        ret_valid = int(dut.ret_valid_o.value)
        wr_valid = int(dut.fifo_wr_valid_o.value)

        # A dropped stream that shows idle holds no chain
        for stream in range(NUM_STREAMS):
            if self.drop_seen[stream] and idle >> stream & 1:
                self.check(not self.active[stream], f"stream {stream} idle with chains "
                           f"{[c.cells[0] for c in self.active[stream]]} not returned")

        # Commands, one per cycle
        candidates = [s for s in range(NUM_STREAMS) if self.plans[s] and room >> s & 1 and
                      (not self.drop[s] or self.drop_pushes[s])]
        cmd_valid = 0
        if candidates and self.rng.random() < self.cmd_rate:
            stream = self.rng.choice(candidates)
            command = self.plans[stream].pop(0)
            if self.drop[stream]:
                self.drop_pushes[stream] -= 1
            if command.kind == RUN_DATA:
                self.active[stream].append(command)
            for lane, sample in enumerate(command.samples):
                self.expected[stream].append((sample[0], sample[1], int(command.sof and lane == 0)))
            if command.kind == RUN_DATA:
                self.owner[command.cells[0]] = (stream, command)
            dut.cmd_stream_i.value = stream
            dut.cmd_i.value = command.word()
            cmd_valid = 1
        dut.cmd_valid_i.value = cmd_valid

        # Cell reads
        rd_ready = int(self.rng.random() < self.read_ready_rate)
        dut.rd_req_ready_i.value = rd_ready
        if rd_valid and rd_ready:
            self.accept_read(int(dut.rd_req_cell_o.value))
        rsp_valid = 0
        if self.reads and self.reads[0][0] <= self.cycle:
            _, cell = self.reads.pop(0)
            data, following = self.cells[cell]
            dut.rd_rsp_i.value = following << (8 * CELL_BYTES) | int.from_bytes(data, "little")
            rsp_valid = 1
        dut.rd_rsp_valid_i.value = rsp_valid

        # Chain returns
        ret_ready = int(self.rng.random() < self.ret_ready_rate)
        dut.ret_ready_i.value = ret_ready
        if ret_valid and ret_ready:
            self.accept_return(unpack_fields(CHAIN, int(dut.ret_chain_o.value)))

        # FIFO writes against the model and the free count seen last cycle
        free = 0
        for stream in range(NUM_STREAMS):
            free |= (FIFO_WORDS - self.fifo[stream]) << (5 * stream)
        dut.fifo_free_i.value = free
        if wr_valid:
            self.accept_word(int(dut.fifo_wr_stream_o.value), int(dut.fifo_wr_word_o.value))
        for stream in range(NUM_STREAMS):
            if self.fifo[stream] and self.rng.random() < self.fifo_rate[stream]:
                self.fifo[stream] -= 1
            elif self.starve_check and not self.fifo[stream] and self.rng.random() < self.fifo_rate[
                    stream] and self.pending_samples(stream) >= LANES:
                self.underflow[stream] += 1

        # Drops
        self.drop_seen = list(self.drop)
        dut.drop_i.value = sum(bit << s for s, bit in enumerate(self.drop))

        self.cycle += 1
        if not self.outstanding():
            self.last_progress = self.cycle
        self.check(self.cycle - self.last_progress < WATCHDOG_CYCLES,
                   "watchdog: work is waiting but nothing moves")

    def accept_read(self, cell):
        self.check(cell in self.cells, f"read of unknown cell {cell}")
        found = None
        for stream in range(NUM_STREAMS):
            for command in self.active[stream]:
                if command.read < len(command.cells):
                    if command.cells[command.read] == cell:
                        found = (stream, command)
                    break
        self.check(found is not None, f"read of cell {cell} out of chain order")
        command = found[1]
        command.read += 1
        latency = self.rng.randrange(*self.read_latency)
        due = max(self.cycle + latency, self.reads[-1][0] + 1 if self.reads else 0)
        self.reads.append((due, cell))
        self.last_progress = self.cycle

    def accept_return(self, chain):
        head = chain["head"]
        self.check(head in self.owner, f"return of unknown chain {chain}")
        stream, command = self.owner.pop(head)
        self.check(chain == command.chain(), f"chain {chain}, expected {command.chain()}")
        if not self.drop_seen[stream]:
            self.check(command.read == len(command.cells),
                       f"chain {head} returned after {command.read} of {len(command.cells)} reads")
            self.check(self.active[stream][0] is command, f"chain {head} returned out of order")
        self.active[stream].remove(command)
        for cell in command.cells:
            del self.cells[cell]
            self.free_cells.insert(0, cell)
        self.returns += 1
        self.last_progress = self.cycle

    def accept_word(self, stream, word):
        self.check(not self.drop_seen[stream], f"write for dropped stream {stream}")
        self.check(self.fifo[stream] < FIFO_WORDS, f"write into full FIFO {stream}")
        self.fifo[stream] += 1
        for lane, got in enumerate(word_lanes(word)):
            self.check(self.expected[stream], f"stream {stream} lane {lane}: extra sample {got}")
            want = self.expected[stream].pop(0)
            self.check(got == want, f"stream {stream} lane {lane} sample {self.words[stream]}: "
                       f"got {got}, expected {want}")
        self.words[stream] += 1
        self.last_progress = self.cycle


async def start(dut, seed):
    bench = Bench(dut, seed)
    cocotb.start_soon(Clock(dut.clk_i, 1666, unit="ps").start())
    dut.rst_ni.value = 0
    for name in ("cmd_valid_i", "cmd_stream_i", "cmd_i", "drop_i", "rd_req_ready_i",
                 "rd_rsp_valid_i", "rd_rsp_i", "ret_ready_i"):
        getattr(dut, name).value = 0
    dut.fifo_free_i.value = sum(FIFO_WORDS << (5 * s) for s in range(NUM_STREAMS))
    for _ in range(5):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await FallingEdge(dut.clk_i)
    return bench


async def run_until_done(bench, limit):
    for _ in range(limit):
        await FallingEdge(bench.dut.clk_i)
        bench.step()
        if not bench.outstanding() and not bench.reads:
            break
    for _ in range(200):
        await FallingEdge(bench.dut.clk_i)
        bench.step()


def check_finished(bench):
    for stream in range(NUM_STREAMS):
        bench.check(not bench.plans[stream], f"stream {stream} commands left")
        bench.check(len(bench.expected[stream]) < LANES,
                    f"stream {stream} still expects {len(bench.expected[stream])} samples")
        bench.check(not bench.active[stream], f"stream {stream} chains never returned")
    bench.check(not bench.owner, f"{len(bench.owner)} chains never returned")


@cocotb.test()
async def plain_full_messages(dut):
    """369-sample 16-bit messages back to back, 24 cells each, with start of frame."""
    bench = await start(dut, 1)
    for stream in range(3):
        for number in range(4):
            bench.data_command(stream, PACK_16BIT, 369, sof=int(number % 2 == 0))
    await run_until_done(bench, 20000)
    check_finished(bench)
    bench.check(bench.returns == 12, f"{bench.returns} returns")


@cocotb.test()
async def bfp_straddling(dut):
    """BFP9 and BFP12 messages of every group count, groups straddling cells."""
    bench = await start(dut, 2)
    for groups in range(1, 53):
        bench.data_command(0, PACK_BFP9, 12 * groups, sof=int(groups % 5 == 0))
    for groups in range(1, 40):
        bench.data_command(1, PACK_BFP12, 12 * groups, sof=int(groups % 7 == 0))
    await run_until_done(bench, 60000)
    check_finished(bench)


@cocotb.test()
async def zero_runs_no_slip(dut):
    """Zero runs of 1 to 3 samples between odd-length messages never slip a lane."""
    bench = await start(dut, 3)
    for stream in range(NUM_STREAMS):
        for _ in range(12):
            bench.zero_command(stream, bench.rng.randrange(1, 4), sof=int(bench.rng.random() < 0.3))
            bench.data_command(stream, PACK_16BIT, bench.rng.randrange(1, 8),
                               sof=int(bench.rng.random() < 0.3))
            bench.data_command(stream, bench.rng.choice([PACK_BFP9, PACK_BFP12]), 12)
        bench.zero_command(stream, 1024, sof=1)
    await run_until_done(bench, 30000)
    check_finished(bench)


@cocotb.test()
async def drop_mid_message(dut):
    """A drop in mid-message returns every chain, writes nothing and restarts clean."""
    bench = await start(dut, 4)
    for stream in range(NUM_STREAMS):
        bench.random_commands(stream, 6)
    for round_number in range(6):
        for _ in range(bench.rng.randrange(50, 400)):
            await FallingEdge(dut.clk_i)
            bench.step()
        victims = bench.rng.sample(range(NUM_STREAMS), 2)
        for stream in victims:
            bench.drop[stream] = 1
            # Playout can still push the answer to a decide made before the stop
            bench.drop_pushes[stream] = bench.rng.randrange(2) if bench.plans[stream] else 0
        waited = 0
        while True:
            await FallingEdge(dut.clk_i)
            idle = int(dut.idle_o.value)
            bench.step()
            waited += 1
            bench.check(waited < 500, f"streams {victims} never idle under drop")
            if (all(idle >> s & 1 for s in victims) and all(bench.drop_seen[s] for s in victims)
                    and not any(bench.drop_pushes[s] for s in victims)):
                break
        for stream in victims:
            bench.check(not bench.active[stream], f"stream {stream} idle with chains held")
            bench.drop[stream] = 0
            bench.active[stream].clear()
            bench.expected[stream].clear()
            bench.random_commands(stream, 4)
        dut._log.info("round %d dropped %s after %d cycles", round_number, victims, waited)
    await run_until_done(bench, 60000)
    check_finished(bench)


@cocotb.test()
async def random_mix(dut):
    """Every packing and zero runs on all streams, with backpressure on every side."""
    bench = await start(dut, 5)
    for stream in range(NUM_STREAMS):
        bench.random_commands(stream, 10)
        bench.fifo_rate[stream] = bench.rng.choice([0.05, 0.2, 0.6, 1.0])
    bench.read_ready_rate = 0.5
    bench.ret_ready_rate = 0.3
    await run_until_done(bench, 80000)
    check_finished(bench)
    dut._log.info("words %s returns %d", bench.words, bench.returns)


@cocotb.test()
async def budget_eight_streams(dut):
    """Eight 122.88 Msps 16-bit streams drained at their real rate never run dry."""
    bench = await start(dut, 6)
    for stream in range(NUM_STREAMS):
        for _ in range(5):
            bench.data_command(stream, PACK_16BIT, 369)
        bench.fifo_rate[stream] = 0.0
    bench.read_latency = (8, 17)
    bench.read_ready_rate = 1.0
    bench.ret_ready_rate = 1.0
    for _ in range(400):
        await FallingEdge(dut.clk_i)
        bench.step()
    # One word of four samples per 16 radio cycles at 491.52 MHz, seen from 600 MHz
    for stream in range(NUM_STREAMS):
        bench.fifo_rate[stream] = 491.52 / 600.0 / 16.0
    bench.starve_check = True
    await run_until_done(bench, 30000)
    check_finished(bench)
    bench.check(sum(bench.underflow) == 0, f"FIFOs ran dry {bench.underflow} times")


@cocotb.test()
async def return_backpressure(dut):
    """Short messages while the cell manager rarely takes a chain, with drops on top."""
    bench = await start(dut, 7)
    for stream in range(NUM_STREAMS):
        for _ in range(8):
            bench.data_command(stream, bench.rng.choice([PACK_16BIT, PACK_BFP9]), 12)
    bench.ret_ready_rate = 0.01
    for _ in range(600):
        await FallingEdge(dut.clk_i)
        bench.step()
    bench.drop[3] = 1
    for _ in range(300):
        await FallingEdge(dut.clk_i)
        bench.step()
    bench.check(not int(dut.idle_o.value) >> 3 & 1 or not bench.active[3],
                "stream 3 idle with chains held")
    bench.ret_ready_rate = 0.5
    while bench.active[3] or not int(dut.idle_o.value) >> 3 & 1:
        await FallingEdge(dut.clk_i)
        bench.step()
    bench.drop[3] = 0
    bench.expected[3].clear()
    await run_until_done(bench, 20000)
    check_finished(bench)
