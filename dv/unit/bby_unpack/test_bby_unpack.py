"""Unpack unit tests with the cell buffer and sample FIFOs modelled in the testbench."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from cocotb.types import LogicArray

from packing_model import (PACK_16BIT, PACK_BFP9, PACK_BFP12, decode, decode_poisoned, encode,
                           message_bytes)

NUM_STREAMS = 8
LANES = 4
CELL_BYTES = 64
CELL_WORDS = 4
WORD_BYTES = 16
CELL_COUNT = 8192
FIFO_WORDS = 16
RUN_DATA = 0
RUN_ZERO = 1
WATCHDOG_CYCLES = 2000
# A read is answered within this many cycles of its acceptance, decoding included
READ_LATENCY_MAX = 18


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


CHAIN = (("head", 13), ("tail", 13), ("length", 10))
RUN_CMD = (("kind", 1), ("sof", 1), ("switch", 1), ("count", 13), ("packing", 2),
           ("chain", 36))
LINK_BYTES_W = 7
MAX_COUNT = 8191


def word_lanes(word):
    """(I, Q, sof, switch) of the four lanes of a sample_word_t, lane 0 first."""
    lanes = []
    for lane in range(LANES):
        q = (word >> (16 * lane)) & 0xFFFF
        i = (word >> (64 + 16 * lane)) & 0xFFFF
        switch = (word >> (128 + lane)) & 1
        sof = (word >> (132 + lane)) & 1
        lanes.append((i - (1 << 16) if i >> 15 else i, q - (1 << 16) if q >> 15 else q, sof,
                      switch))
    return lanes


class Command:
    def __init__(self, kind, sof, count, packing=0, cells=None, samples=None, zeroed=None,
                 switch=0):
        self.kind = kind
        self.sof = sof
        self.switch = switch
        self.count = count
        self.packing = packing
        self.cells = cells or []
        self.samples = samples
        self.zeroed = zeroed or [False] * count
        self.read = 0

    def chain(self):
        if not self.cells:
            return {"head": 0, "tail": 0, "length": 0}
        return {"head": self.cells[0], "tail": self.cells[-1], "length": len(self.cells)}

    def word(self):
        word = pack_fields(RUN_CMD, {"kind": self.kind, "sof": self.sof, "switch": self.switch,
                                     "count": self.count, "packing": self.packing or 0,
                                     "chain": pack_fields(CHAIN, self.chain())})
        if self.packing is not None:
            return word

        # Unknown packing (X), as a zero run may carry
        bits = list(format(word, f"0{sum(width for _, width in RUN_CMD)}b"))
        first = sum(width for _, width in RUN_CMD[:4])
        bits[first:first + 2] = "XX"
        return LogicArray("".join(bits))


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
        self.read_latency = (1, READ_LATENCY_MAX + 1)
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
        self.zeroed = [0] * NUM_STREAMS
        self.returns = 0
        self.underflow = [0] * NUM_STREAMS
        self.starve_check = False
        self.switch_words = [[] for _ in range(NUM_STREAMS)]
        self.read_log = []

    def check(self, condition, message):
        assert condition, f"cycle {self.cycle}: {message}"

    # Messages and runs
    #
    # A message's payload is stored as the sender's fragments, each from byte
    # 0 of a cell of its own, so every fragment's last cell holds 1 to 64
    # bytes. Fragments gives their byte counts, and by default the message is
    # whole. Each cell keeps a link byte count, and the message's last cell a
    # stale one (stale_count, or a random 1 to 64) as left by an earlier use.
    #
    # The link of the last cell is a random cell, or unknown (X) with
    # unknown_tail_link, as in a link RAM whose entry was never written.
    #
    # Poison names the uncorrectable words of the message as (cell, word)
    # pairs, counting the message's cells from 0. A poison rate instead marks
    # each word of the message at random.
    def data_command(self, stream, packing, count, sof=0, poison=(), poison_rate=0.0, switch=0,
                     fragments=None, stale_count=None, max_shift=None, unknown_tail_link=False):
        payload = encode(self.rng, packing, count, max_shift)
        self.check(len(payload) == message_bytes(packing, count), "encoder length")
        fragments = fragments or [len(payload)]
        self.check(sum(fragments) == len(payload) and min(fragments) > 0, "fragment sizes")
        spans = []
        start = 0
        for size in fragments:
            for offset in range(0, size, CELL_BYTES):
                spans.append((start + offset, min(CELL_BYTES, size - offset)))
            start += size
        poison = set(poison)
        if poison_rate:
            poison |= {(index, word) for index in range(len(spans)) for word in range(CELL_WORDS)
                       if self.rng.random() < poison_rate}
        poisoned = {first + WORD_BYTES * word + b
                    for index, (first, size) in enumerate(spans) for word in range(CELL_WORDS)
                    if (index, word) in poison
                    for b in range(WORD_BYTES) if WORD_BYTES * word + b < size}
        samples, zeroed = decode_poisoned(packing, payload, count, poisoned)
        cells = []
        for index, (first, size) in enumerate(spans):
            cell = self.free_cells.pop()
            cells.append(cell)
            marks = sum(1 << word for word in range(CELL_WORDS) if (index, word) in poison)
            # Bytes past the count are whatever the cell held before
            data = payload[first:first + size] + bytes(
                self.rng.randrange(256) for _ in range(CELL_BYTES - size))
            self.cells[cell] = [data, self.rng.randrange(CELL_COUNT), marks, size]
        for cell, following in zip(cells, cells[1:]):
            self.cells[cell][1] = following
        if unknown_tail_link:
            self.cells[cells[-1]][1] = None
        self.cells[cells[-1]][3] = stale_count if stale_count is not None else self.rng.randrange(
            1, CELL_BYTES + 1)
        command = Command(RUN_DATA, sof, count, packing, cells, samples, zeroed, switch)
        self.plans[stream].append(command)
        return command

    def zero_command(self, stream, count, sof=0, switch=0, unknown_packing=False):
        command = Command(RUN_ZERO, sof, count, None if unknown_packing else 0,
                          samples=[(0, 0)] * count, switch=switch)
        self.plans[stream].append(command)
        return command

    def random_fragments(self, total):
        """Random fragment sizes of a message, one-byte fragments included."""
        sizes = []
        while total:
            size = min(total, self.rng.choice([1, 1, 2, 3, 5, 27, 28, 37, 63, 64, 65, 100,
                                               self.rng.randrange(1, 1493)]))
            sizes.append(size)
            total -= size
        return sizes[:31] + ([sum(sizes[31:])] if sizes[31:] else [])

    def random_commands(self, stream, number, packings=(0, 1, 2), zero_rate=0.3, poison_rate=0.0,
                        switch_rate=0.0, fragment_rate=0.0):
        for _ in range(number):
            sof = int(self.rng.random() < 0.2)
            switch = int(sof and switch_rate > 0 and self.rng.random() < switch_rate)
            if self.rng.random() < zero_rate:
                count = self.rng.choice([1, 2, 3, self.rng.randrange(1, 64),
                                         self.rng.randrange(1, 1025)])
                self.zero_command(stream, count, sof, switch)
                continue
            packing = self.rng.choice(packings)
            if packing == PACK_16BIT:
                count = self.rng.choice([369, 1, 2, 3, self.rng.randrange(1, 370)])
            elif packing == PACK_BFP9:
                count = 12 * self.rng.randrange(1, 53)
            else:
                count = 12 * self.rng.randrange(1, 40)
            fragments = None
            if self.rng.random() < fragment_rate:
                fragments = self.random_fragments(message_bytes(packing, count))
            self.data_command(stream, packing, count, sof, poison_rate=poison_rate, switch=switch,
                              fragments=fragments, max_shift=15 if fragments else None)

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
        zeroed_valid = int(dut.ecc_zeroed_valid_o.value)
        zeroed_stream = int(dut.ecc_zeroed_stream_o.value)
        zeroed_count = int(dut.ecc_zeroed_count_o.value)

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
            for index, (sample, zeroed) in enumerate(zip(command.samples, command.zeroed)):
                first = index == 0
                self.expected[stream].append((sample[0], sample[1], int(command.sof and first),
                                              int(command.switch and first), zeroed))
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
            data, following, marks, size = self.cells[cell]
            low_width = 8 * CELL_BYTES + CELL_WORDS + LINK_BYTES_W
            low = (size << (8 * CELL_BYTES + CELL_WORDS) | marks << (8 * CELL_BYTES)
                   | int.from_bytes(data, "little"))
            if following is None:
                link_width = len(dut.rd_rsp_i) - low_width
                dut.rd_rsp_i.value = LogicArray("X" * link_width + format(low, f"0{low_width}b"))
            else:
                dut.rd_rsp_i.value = following << low_width | low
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
            self.accept_word(int(dut.fifo_wr_stream_o.value), int(dut.fifo_wr_word_o.value),
                             (zeroed_valid, zeroed_stream, zeroed_count))
        else:
            self.check(not zeroed_valid, "zeroed count without a FIFO write")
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
        self.read_log.append((self.cycle, found[0]))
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

    def accept_word(self, stream, word, zeroed_output):
        self.check(not self.drop_seen[stream], f"write for dropped stream {stream}")
        self.check(self.fifo[stream] < FIFO_WORDS, f"write into full FIFO {stream}")
        self.fifo[stream] += 1
        zeroed = 0
        for lane, got in enumerate(word_lanes(word)):
            self.check(self.expected[stream], f"stream {stream} lane {lane}: extra sample {got}")
            want = self.expected[stream].pop(0)
            self.check(got == want[:4], f"stream {stream} lane {lane} word {self.words[stream]}: "
                       f"got {got}, expected {want[:4]}")
            zeroed += want[4]
            if got[3]:
                self.switch_words[stream].append((self.words[stream], lane))
        want_output = (1, stream, zeroed) if zeroed else (0,)
        got_output = zeroed_output if zeroed_output[0] else (0,)
        self.check(got_output == want_output, f"stream {stream} word {self.words[stream]}: zeroed "
                   f"(valid, stream, count) {got_output}, expected {want_output}")
        self.zeroed[stream] += zeroed
        self.words[stream] += 1
        self.last_progress = self.cycle


async def start(dut, seed, clock=True):
    bench = Bench(dut, seed)
    if clock:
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


def check_zeroed(bench, stream, commands, count):
    """The stream's zeroed total against the model's flags and a count worked out by hand."""
    flagged = sum(sum(command.zeroed) for command in commands)
    bench.check(flagged == count, f"stream {stream}: model zeroes {flagged}, expected {count}")
    bench.check(bench.zeroed[stream] == count,
                f"stream {stream}: {bench.zeroed[stream]} samples counted zeroed, expected {count}")


def flush(bench, stream):
    """A zero run that pushes the residual of the stream's last message into the FIFO."""
    bench.zero_command(stream, LANES)


async def stop_rounds(dut, bench, rounds, poison_rate=0.0, switch_rate=0.0):
    """Stops of two random streams at random points, each stream restarting with new work."""
    for round_number in range(rounds):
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
            bench.random_commands(stream, 4, poison_rate=poison_rate, switch_rate=switch_rate)
        dut._log.info("round %d dropped %s after %d cycles", round_number, victims, waited)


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
async def zero_run_after_unknown_link(dut):
    """Zero runs of several steps, some of unknown packing, after messages whose last cell has an
    unknown link."""
    bench = await start(dut, 21)
    for stream in range(NUM_STREAMS):
        packing = [PACK_16BIT, PACK_BFP9, PACK_BFP12][stream % 3]
        count = 12 * (stream + 1)
        bench.data_command(stream, packing, count, sof=1, unknown_tail_link=True)
        bench.zero_command(stream, bench.rng.choice([33, 100, 1024]), unknown_packing=True)
        bench.data_command(stream, packing, count, fragments=[
            message_bytes(packing, count) - 1, 1] if stream % 2 else None, unknown_tail_link=True)
        bench.zero_command(stream, 65, sof=1, unknown_packing=stream % 2 == 0)
    await run_until_done(bench, 30000)
    check_finished(bench)


@cocotb.test()
async def drop_mid_message(dut):
    """A drop in mid-message returns every chain, writes nothing and restarts clean."""
    bench = await start(dut, 4)
    for stream in range(NUM_STREAMS):
        bench.random_commands(stream, 6)
    await stop_rounds(dut, bench, 6)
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
    bench.read_latency = (READ_LATENCY_MAX - 8, READ_LATENCY_MAX + 1)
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


async def poison_cases(dut, seed, packing, limit, cases):
    """One message per case (stream, count, poisoned words, zeroed) and a flush, then each stream's zeroed
    total. A case with zeroed None takes the model's count, which must not be zero. A case may
    add its fragment sizes and packing after the count."""
    bench = await start(dut, seed)
    commands = {}
    for stream, count, poison, _, *rest in cases:
        fragments = rest[0] if rest else None
        case_packing = rest[1] if len(rest) > 1 else packing
        commands[stream] = [bench.data_command(stream, case_packing, count, sof=1, poison=poison,
                                               fragments=fragments, max_shift=15)]
        flush(bench, stream)
    await run_until_done(bench, limit)
    check_finished(bench)
    for stream, _, _, zeroed, *_ in cases:
        if zeroed is None:
            zeroed = sum(commands[stream][0].zeroed)
            bench.check(zeroed > 0, f"stream {stream}: nothing zeroed")
        check_zeroed(bench, stream, commands[stream], zeroed)


@cocotb.test()
async def poison_plain(dut):
    """16-bit messages: a poisoned word zeroes its four samples, padding zeroes nothing."""
    # 369 samples fill 1,476 bytes, so cell 23 holds sample 368 and then padding
    await poison_cases(dut, 8, PACK_16BIT, 20000, [
        (0, 369, [(0, 0), (5, 2), (23, 1)], 8),
        (1, 369, [(23, 0), (23, 3)], 1),
        (2, 5, [(0, 1)], 1),
        (3, 5, [(0, 2), (0, 3)], 0),
        (4, 369, [(c, w) for c in range(24) for w in range(CELL_WORDS)], 369),
        (5, 7, [(0, 0), (0, 1)], 7),
    ])


@cocotb.test()
async def poison_bfp9(dut):
    """BFP9: pairs that share a byte with a poisoned word, and groups straddling two cells."""
    # Groups of 28 bytes. Group 1 starts at byte 28 in word 1, and group 2
    # spans bytes 56 to 83 across the first two cells.
    await poison_cases(dut, 9, PACK_BFP9, 30000, [
        (0, 12, [(0, 1)], 6),
        (1, 12, [(0, 2), (0, 3)], 0),
        (2, 48, [(0, 3)], 16),
        (3, 48, [(1, 0)], 8),
        (4, 48, [(0, 1), (1, 0)], 26),
        (5, 624, [(0, 0), (3, 1), (7, 2), (12, 3), (19, 0), (27, 3)], None),
    ])


@cocotb.test()
async def poison_bfp12(dut):
    """BFP12: a poisoned shift byte zeroes its whole group, in either cell of a straddle."""
    # Groups of 37 bytes. Group 3 starts at byte 111, the last of word 2 of cell
    # 1, and group 19 at byte 703, the last of cell 10.
    await poison_cases(dut, 10, PACK_BFP12, 30000, [
        (0, 48, [(1, 2)], 17),
        (1, 288, [(10, 3)], 17),
        (2, 288, [(11, 0)], 6),
        (3, 12, [(0, 3)], 0),
        (4, 12, [(0, 2)], 2),
        (5, 468, [(1, 1), (2, 3), (4, 0), (4, 1), (4, 2), (4, 3), (8, 2)], None),
    ])


@cocotb.test()
async def poison_between_zero_runs(dut):
    """Zero runs between poisoned messages are never counted, and no lane slips."""
    bench = await start(dut, 11)
    commands = [[] for _ in range(NUM_STREAMS)]
    for stream in range(NUM_STREAMS):
        for _ in range(10):
            sof = int(bench.rng.random() < 0.3)
            bench.zero_command(stream, bench.rng.randrange(1, 40), sof)
            packing = bench.rng.choice([PACK_16BIT, PACK_BFP9, PACK_BFP12])
            if packing == PACK_16BIT:
                count = bench.rng.randrange(1, 30)
            else:
                count = 12 * bench.rng.randrange(1, 6)
            commands[stream].append(bench.data_command(stream, packing, count, poison_rate=0.3))
        flush(bench, stream)
    await run_until_done(bench, 30000)
    check_finished(bench)
    for stream in range(NUM_STREAMS):
        check_zeroed(bench, stream, commands[stream], sum(sum(c.zeroed) for c in commands[stream]))
    bench.check(sum(bench.zeroed) > 0, "no sample was zeroed")


@cocotb.test()
async def poison_random(dut):
    """Random poison over random messages of every packing, with backpressure."""
    bench = await start(dut, 12)
    for stream in range(NUM_STREAMS):
        bench.random_commands(stream, 10, poison_rate=0.1)
        bench.fifo_rate[stream] = bench.rng.choice([0.05, 0.2, 0.6, 1.0])
    bench.read_ready_rate = 0.5
    bench.ret_ready_rate = 0.3
    await run_until_done(bench, 80000)
    check_finished(bench)
    dut._log.info("words %s zeroed %s", bench.words, bench.zeroed)
    bench.check(sum(bench.zeroed) > 0, "no sample was zeroed")


@cocotb.test()
async def poison_with_stops(dut):
    """Random poison while streams are stopped mid-message: nothing of a stop is counted."""
    bench = await start(dut, 13)
    for stream in range(NUM_STREAMS):
        bench.random_commands(stream, 6, poison_rate=0.1)
    await stop_rounds(dut, bench, 6, poison_rate=0.1)
    await run_until_done(bench, 60000)
    check_finished(bench)
    bench.check(sum(bench.zeroed) > 0, "no sample was zeroed")


# Flagged runs by stream: (kind, packing, counts)
SWITCH_RUNS = [
    (RUN_DATA, PACK_16BIT, (1, 2, 3, 5, 22)),
    (RUN_DATA, PACK_16BIT, (369, 250)),
    (RUN_DATA, PACK_BFP9, (12, 36)),
    (RUN_DATA, PACK_BFP9, (624, 300)),
    (RUN_DATA, PACK_BFP12, (12, 24)),
    (RUN_DATA, PACK_BFP12, (288, 468)),
    (RUN_ZERO, None, (1, 2, 3, 7)),
    (RUN_ZERO, None, (1024, 700)),
]


def flagged_run(bench, stream, kind, packing, count):
    if kind == RUN_ZERO:
        return bench.zero_command(stream, count, sof=1, switch=1)
    return bench.data_command(stream, packing, count, sof=1, switch=1)


@cocotb.test()
async def switch_flag_every_offset(dut):
    """A flagged run puts its flag on the lane of its first sample after 0 to 3 residual samples."""
    bench = await start(dut, 14)
    offsets = [[] for _ in range(NUM_STREAMS)]
    for stream, (kind, packing, counts) in enumerate(SWITCH_RUNS):
        total = 0
        for offset in [0, 1, 2, 3, 3, 2, 1, 0]:
            # Lead-in that leaves the wanted residual, by zeros or by a 16-bit message
            lead = (offset - total) % LANES + LANES * bench.rng.randrange(2)
            if lead:
                if bench.rng.randrange(2):
                    bench.zero_command(stream, lead, sof=int(bench.rng.random() < 0.5))
                else:
                    bench.data_command(stream, PACK_16BIT, lead, sof=int(bench.rng.random() < 0.5))
                total += lead
            offsets[stream].append(total % LANES)
            count = bench.rng.choice(counts)
            flagged_run(bench, stream, kind, packing, count)
            total += count
            # A frame start without a switch right behind it
            tail = bench.rng.randrange(1, 6)
            bench.data_command(stream, PACK_16BIT, tail, sof=1)
            total += tail
        flush(bench, stream)
    await run_until_done(bench, 80000)
    check_finished(bench)
    for stream in range(NUM_STREAMS):
        lanes = [lane for _, lane in bench.switch_words[stream]]
        bench.check(lanes == offsets[stream],
                    f"stream {stream}: flags on lanes {lanes}, expected {offsets[stream]}")


@cocotb.test()
async def switch_flag_dropped_in_residual(dut):
    """A flag still in the residual is lost with a stop and never reaches a later run."""
    bench = await start(dut, 15)
    bench.zero_command(0, 2, sof=1, switch=1)
    bench.data_command(1, PACK_16BIT, 3, sof=1, switch=1)
    bench.zero_command(2, 1, sof=1, switch=1)
    bench.data_command(3, PACK_16BIT, 3, sof=1, switch=1)
    for _ in range(300):
        await FallingEdge(dut.clk_i)
        bench.step()
    idle = int(dut.idle_o.value)
    for stream in range(4):
        bench.check(not idle >> stream & 1, f"stream {stream} holds no residual")
        bench.check(bench.words[stream] == 0, f"stream {stream} wrote a word early")

    # Stop streams 0 and 1, keep 2 and 3 as the control
    bench.drop[0] = bench.drop[1] = 1
    for _ in range(50):
        await FallingEdge(dut.clk_i)
        bench.step()
    idle = int(dut.idle_o.value)
    bench.check(idle & 0x3 == 0x3, "stopped streams not idle")
    bench.drop[0] = bench.drop[1] = 0
    for stream in range(4):
        if stream < 2:
            bench.expected[stream].clear()
        bench.data_command(stream, PACK_16BIT, 9)
        bench.zero_command(stream, 7)
    await run_until_done(bench, 5000)
    check_finished(bench)
    for stream in range(2):
        bench.check(not bench.switch_words[stream], f"stream {stream}: flag after the stop")
    for stream in (2, 3):
        bench.check(bench.switch_words[stream] == [(0, 0)],
                    f"stream {stream}: flags {bench.switch_words[stream]}, expected word 0 lane 0")


@cocotb.test()
async def switch_flag_random_with_stops(dut):
    """Random flagged runs of every kind while streams are stopped mid-message."""
    bench = await start(dut, 16)
    for stream in range(NUM_STREAMS):
        bench.random_commands(stream, 16, switch_rate=0.6)
    await stop_rounds(dut, bench, 6, switch_rate=0.6)
    await run_until_done(bench, 80000)
    check_finished(bench)
    flags = sum(len(words) for words in bench.switch_words)
    dut._log.info("switch flags seen %d", flags)
    bench.check(flags >= 5, f"only {flags} switch flags written")


@cocotb.test()
async def short_cells_plain(dut):
    """16-bit messages whose fragments end at every byte of a sample, up to three in one sample."""
    bench = await start(dut, 17)
    splits = [[k, 80 - k] for k in range(1, 12)]
    splits += [[5, 1, 1, 1, 72], [1, 1, 1, 1, 76], [2, 2, 76], [3, 1, 76], [63, 2, 15],
               [65, 15], [64, 1, 15], [79, 1], [1, 79], [30, 30, 20]]
    for number, fragments in enumerate(splits):
        stream = number % NUM_STREAMS
        bench.data_command(stream, PACK_16BIT, 20, sof=int(number % 3 == 0), fragments=fragments)
        if number % 4 == 1:
            bench.zero_command(stream, bench.rng.randrange(1, 4))
    for stream in range(NUM_STREAMS):
        flush(bench, stream)
    await run_until_done(bench, 20000)
    check_finished(bench)


@cocotb.test()
async def short_cells_bfp(dut):
    """BFP9 and BFP12 groups across several short cells, one-byte cells and shifts up to 15."""
    bench = await start(dut, 18)
    cases = [
        (PACK_BFP9, 24, [1, 27, 28]),
        (PACK_BFP9, 24, [1, 1, 1, 1, 52]),
        (PACK_BFP9, 36, [20, 1, 1, 1, 61]),
        (PACK_BFP9, 36, [27, 1, 56]),
        (PACK_BFP9, 36, [29, 1, 1, 1, 52]),
        (PACK_BFP9, 120, [64, 1, 64, 1, 64, 1, 85]),
        (PACK_BFP12, 24, [1, 36, 37]),
        (PACK_BFP12, 24, [36, 1, 37]),
        (PACK_BFP12, 36, [10, 1, 1, 1, 1, 1, 96]),
        (PACK_BFP12, 48, [37, 1, 36, 1, 73]),
        (PACK_BFP12, 120, [64, 1, 1, 64, 2, 64, 174]),
        (PACK_BFP12, 12, [1] * 31 + [6]),
    ]
    for number, (packing, count, fragments) in enumerate(cases):
        stream = number % NUM_STREAMS
        bench.data_command(stream, packing, count, sof=int(number % 2 == 0), fragments=fragments,
                           max_shift=15)
    for stream in range(NUM_STREAMS):
        for _ in range(6):
            packing = bench.rng.choice([PACK_BFP9, PACK_BFP12])
            count = 12 * bench.rng.randrange(1, 20)
            size = message_bytes(packing, count)
            bench.data_command(stream, packing, count, fragments=bench.random_fragments(size),
                               max_shift=15)
        flush(bench, stream)
    await run_until_done(bench, 40000)
    check_finished(bench)


@cocotb.test()
async def short_cells_poison(dut):
    """A poisoned word in a short cell zeroes the samples and groups whose bytes it carries."""
    # Stream 0: payload byte 2 alone in cell 1, part of sample 0. Stream 2:
    # the shift byte of group 0 alone in cell 0. Stream 3: byte 36 alone, the
    # last of BFP12 group 0, holds only pair 11. Stream 4: byte 21 alone, in
    # BFP9 pairs 8 and 9. Stream 5: word 3 of cell 0 (samples 12 to 15) and
    # cell 1 holding bytes 64 to 66 (sample 16).
    await poison_cases(dut, 19, PACK_16BIT, 20000, [
        (0, 8, [(1, 0)], 1, [2, 1, 1, 28]),
        (1, 8, [(0, 0)], 1, [3, 29]),
        (2, 24, [(0, 0)], 12, [1, 27, 28], PACK_BFP9),
        (3, 24, [(1, 0)], 1, [36, 1, 37], PACK_BFP12),
        (4, 24, [(2, 0)], 2, [20, 1, 1, 34], PACK_BFP9),
        (5, 20, [(0, 3), (1, 0)], 5, [64, 3, 13]),
        (6, 36, [(1, 0), (3, 0)], None, [27, 1, 1, 1, 54], PACK_BFP9),
        (7, 120, [(2, 0), (3, 0)], None, [64, 1, 1, 64, 2, 64, 174], PACK_BFP12),
    ])


@cocotb.test()
async def stale_last_count(dut):
    """The link count of a message's last cell is ignored, even where it is below its bytes."""
    bench = await start(dut, 20)
    cases = [
        (PACK_16BIT, 5, None, 1),
        (PACK_16BIT, 16, None, 1),
        (PACK_16BIT, 21, None, 0),
        (PACK_16BIT, 20, [70, 10], 127),
        (PACK_BFP9, 12, None, 1),
        (PACK_BFP9, 36, [63, 21], 1),
        (PACK_BFP12, 24, None, 3),
        (PACK_BFP12, 12, [36, 1], 64),
    ]
    for number, (packing, count, fragments, stale) in enumerate(cases):
        bench.data_command(number, packing, count, sof=1, fragments=fragments, stale_count=stale)
        flush(bench, number)
    await run_until_done(bench, 20000)
    check_finished(bench)


@cocotb.test()
async def long_messages(dut):
    """Counts up to 8,191 and chains of 512 cells and more, whole and in 32 fragments."""
    bench = await start(dut, 21)
    long_plain = message_bytes(PACK_16BIT, MAX_COUNT)
    bench.data_command(0, PACK_16BIT, MAX_COUNT, sof=1)
    bench.data_command(1, PACK_BFP9, 8184, sof=1)
    bench.data_command(2, PACK_BFP12, 8184, sof=1)
    # Fragments of 1,025 bytes take 17 cells each
    sizes = [1025] * 31
    bench.data_command(3, PACK_16BIT, MAX_COUNT, fragments=sizes + [long_plain - sum(sizes)])
    sizes = [bench.rng.randrange(1, 1493) for _ in range(31)]
    bench.data_command(4, PACK_16BIT, MAX_COUNT, fragments=sizes + [long_plain - sum(sizes)])
    bench.data_command(5, PACK_16BIT, 4096, sof=1)
    chains = {stream: len(bench.plans[stream][0].cells) for stream in range(6)}
    dut._log.info("cells per chain %s", chains)
    bench.check(chains[0] == 512 and chains[3] == 543, f"chains {chains}")
    for stream in range(6):
        flush(bench, stream)
    await run_until_done(bench, 60000)
    check_finished(bench)


@cocotb.test()
async def short_cells_random(dut):
    """Random fragmented messages with poison, backpressure and stops."""
    bench = await start(dut, 22)
    for stream in range(NUM_STREAMS):
        bench.random_commands(stream, 8, poison_rate=0.05, fragment_rate=0.6)
        bench.fifo_rate[stream] = bench.rng.choice([0.05, 0.2, 0.6, 1.0])
    bench.read_ready_rate = 0.6
    bench.ret_ready_rate = 0.4
    await stop_rounds(dut, bench, 4, poison_rate=0.05)
    await run_until_done(bench, 80000)
    check_finished(bench)


def rate_messages(bench, stream, packing, cell_bytes, total):
    """Messages of `total` sample bytes or less, every cell holding cell_bytes."""
    group = 4 if packing == PACK_16BIT else (28 if packing == PACK_BFP9 else 37)
    count = (total // group) * (1 if packing == PACK_16BIT else GROUP_SAMPLES)
    length = message_bytes(packing, count)
    sizes = [cell_bytes] * (length // cell_bytes)
    if length % cell_bytes:
        sizes.append(length % cell_bytes)
    bench.data_command(stream, packing, count, fragments=sizes)
    return count


async def measure_rate(dut, bench, streams, packing, cell_bytes, messages=3):
    """Steady reads of busy streams with every read answered at the bound and FIFOs drained at
    once. Returns cells and samples per cycle of one stream, the least of the streams."""
    bench.read_latency = (READ_LATENCY_MAX, READ_LATENCY_MAX + 1)
    bench.read_ready_rate = 1.0
    bench.ret_ready_rate = 1.0
    bytes_per_sample = {PACK_16BIT: 4, PACK_BFP9: 28 / 12, PACK_BFP12: 37 / 12}[packing]
    for stream in streams:
        for _ in range(messages):
            rate_messages(bench, stream, packing, cell_bytes, 1920)
    for _ in range(60000):
        await FallingEdge(dut.clk_i)
        bench.step()
        if not bench.outstanding() and not bench.reads:
            break
    for _ in range(100):
        await FallingEdge(dut.clk_i)
        bench.step()
    check_finished(bench)
    periods = []
    for stream in streams:
        cycles = [cycle for cycle, owner in bench.read_log if owner == stream]
        # Skip the first and last message so the pipeline is full
        steady = cycles[len(cycles) // messages:-(len(cycles) // messages)]
        periods.append((steady[-1] - steady[0]) / (len(steady) - 1))
    period = max(periods)
    return period, 1 / period, cell_bytes / bytes_per_sample / period


# Cell period of a busy stream at the read bound: the pick, its registered
# issue, the read, the response buffer and the build, then one cycle to free
# the stream. The four read buffer entries each serve one read per period less
# one cycle, and the streams share them round robin.
READ_BUFFER = 4
STREAM_PERIOD = READ_LATENCY_MAX + 5


def period_bound(streams):
    return max(STREAM_PERIOD, (STREAM_PERIOD - 1) * streams / READ_BUFFER)


@cocotb.test()
async def cell_rate(dut):
    """Cells per cycle of one, two and eight busy streams for cells of 12 to 64 bytes."""
    first = True
    cases = [(streams, cell_bytes) for streams in (1, 2) for cell_bytes in (12, 16, 20, 24, 32, 64)]
    cases += [(8, 12), (8, 64)]
    for streams, cell_bytes in cases:
        bench = await start(dut, 23, clock=first)
        first = False
        period, cells, samples = await measure_rate(dut, bench, list(range(streams)), PACK_16BIT,
                                                    cell_bytes)
        dut._log.info("%d streams, %2d-byte cells: period %.2f cycles, %.4f cells and %.4f "
                      "samples per cycle", streams, cell_bytes, period, cells, samples)
        bench.check(period <= period_bound(streams),
                    f"{streams} streams, {cell_bytes}-byte cells: period {period:.2f}, "
                    f"bound {period_bound(streams):.2f}")
