"""Tests of bby_cellmgr against the shadow model in cellmgr_bench."""
import cocotb
from cocotb.triggers import RisingEdge, with_timeout

import ecc
from cellmgr_bench import (CELL_BYTES, CELL_COUNT, CELL_W, CELL_WORDS, MAX_FRAME_CELLS,
                           MAX_WRITE_WAIT, RETURN_REASSEMBLY, Bench, Chain)

PARSER_WRITE_DEPTH = 2
PARSER_DROP_DEPTH = 2
LINK_QUEUE_BOUND = 2


def seed():
    return int(cocotb.RANDOM_SEED)


def report(dut, bench):
    dut._log.info("allocated %d, returned %d, reads checked %d, longest read %d cycles, "
                  "longest write wait %d cycles", bench.allocated_cells, bench.returned_cells,
                  bench.checked_reads, bench.max_read_latency, bench.max_write_wait)


@cocotb.test()
async def random_traffic(dut):
    """Traffic at the specified rates, then a phase of many returns."""
    bench = Bench(dut, seed())
    bench.write_gap = 4
    bench.read_gap = 2
    await bench.start()
    await with_timeout(bench.run(6000), 1, "ms")
    bench.return_chance = 0.3
    await with_timeout(bench.run(2000), 1, "ms")
    await with_timeout(bench.drain(), 1, "ms")
    report(dut, bench)
    assert bench.checked_reads > 300
    assert bench.returned_cells > 500
    assert bench.clean_reads == bench.checked_reads
    assert bench.corrected_words == 0 and bench.uncorrectable_words == 0


@cocotb.test()
async def stress_traffic(dut):
    """Writes back to back from both ports and reads at twice the specified rate, with many returns.

    Back-to-back writes need more than one link write per cycle, which is far
    beyond the link RAM and the line rate, so writes wait as long as they must.
    Every read must still answer within its bound.
    """
    bench = Bench(dut, seed() + 1)
    bench.write_gap = 0
    bench.check_write_wait = False
    bench.read_gap = 2
    bench.alloc_chance = 0.9
    bench.write_chance = 1.0
    bench.return_chance = 0.2
    bench.single_return_chance = 0.05
    await bench.start()
    await with_timeout(bench.run(5000), 1, "ms")
    await with_timeout(bench.drain(), 1, "ms")
    report(dut, bench)
    assert bench.checked_reads > 300
    assert bench.returned_cells > 1000


@cocotb.test()
async def read_of_queued_links(dut):
    """Chains read head first as soon as they are written, while both link-write queues are full.

    The link of such a read is often still queued, and the read must take it
    from the queue.
    """
    bench = Bench(dut, seed() + 7)
    bench.write_gap = 0
    bench.write_chance = 1.0
    bench.alloc_chance = 1.0
    bench.longest_message = 4
    bench.read_chance = 0.0
    bench.read_gap = 0
    bench.read_request_chance = 1.0
    bench.read_at_once = True
    bench.return_chance = 0.3
    bench.check_write_wait = False
    forwarded = [0]

    async def count():
        while True:
            await RisingEdge(dut.clk_i)
            if dut.read_link_grant.value == 1 and dut.link_forward_hit.value == 1:
                forwarded[0] += 1

    await bench.start()
    cocotb.start_soon(count())
    await with_timeout(bench.run(6000), 1, "ms")
    await with_timeout(bench.drain(), 1, "ms")
    report(dut, bench)
    dut._log.info("%d links taken from a queue", forwarded[0])
    assert bench.checked_reads > 1000
    assert forwarded[0] > 10


@cocotb.test()
async def read_throughput(dut):
    """Unpack reads back to back while both ports write at the specified rate."""
    bench = Bench(dut, seed() + 4)
    bench.write_gap = 8
    bench.read_gap = 0
    bench.read_chance = 1.0
    bench.read_request_chance = 1.0
    bench.return_chance = 0.02
    await bench.start()
    await with_timeout(bench.run(1000), 1, "ms")
    reads = bench.checked_reads
    await with_timeout(bench.run(2000), 1, "ms")
    rate = (bench.checked_reads - reads) / 2000
    await with_timeout(bench.drain(), 1, "ms")
    report(dut, bench)
    dut._log.info("%.2f reads per cycle", rate)
    assert rate >= 0.5


@cocotb.test()
async def first_splice_after_reset(dut):
    """Chains returned right after reset must not be linked behind the reset tail, cell 0."""
    bench = Bench(dut, seed() + 2)
    bench.auto_messages = False
    bench.read_chance = 0.0
    bench.return_chance = 0.0
    bench.single_return_chance = 0.0
    bench.garbage_tail_chance = 0.0
    bench.alloc_chance = 1.0
    bench.write_chance = 1.0
    bench.write_gap = 0
    bench.check_latency = False
    await bench.start()

    await bench.wait_for(lambda: all(len(pool) >= 6 for pool in bench.pool), 200)
    bench.alloc_chance = 0.0
    live = next(p for p in range(2) if 0 in bench.pool[p])
    bench.pool[live].remove(0)
    bench.pool[live].insert(0, 0)
    kept = bench.plan_message(live, 3)
    dropped = bench.plan_message(1 - live, 2)
    await bench.wait_for(lambda: kept in bench.chains and dropped in bench.chains, 200)

    # Two splices onto empty lists, then one onto a tail
    bench.chains.remove(dropped)
    bench.give_back(3, dropped.cells)
    bench.give_back(0, [bench.pool[live].pop()])
    await bench.wait_for(lambda: bench.returns[3] is None and bench.returns[0] is None, 100)
    bench.give_back(4, [bench.pool[1 - live].pop()])
    await bench.run(20)

    assert bench.links.get(0) == kept.cells[1]
    reads = bench.checked_reads
    bench.read_cells(kept, kept.cells)
    await bench.wait_for(lambda: kept.reading == 0, 200)
    assert bench.checked_reads == reads + 3

    # More traffic through lists that began with these splices
    bench.auto_messages = True
    bench.write_gap = 4
    bench.check_latency = True
    bench.alloc_chance = 0.8
    bench.return_chance = 0.3
    bench.read_chance = 0.2
    bench.held_limit = 300
    await with_timeout(bench.run(3000), 1, "ms")
    await with_timeout(bench.drain(), 1, "ms")
    report(dut, bench)


@cocotb.test()
async def exhaustion_and_recovery(dut):
    """Take every cell, meet a pop and a splice on a one-cell list, then recover."""
    bench = Bench(dut, seed() + 3, held_limit=CELL_COUNT)
    bench.alloc_chance = 1.0
    bench.write_chance = 1.0
    bench.write_gap = 3
    bench.read_chance = 0.05
    bench.return_chance = 0.0
    bench.single_return_chance = 0.0
    await bench.start()

    # Exhaustion
    await with_timeout(bench.wait_for(lambda: len(bench.owned) == CELL_COUNT, 12000), 1, "ms")

    # Both ports keep asking while no cell is free, and none is handed out
    bench.held_limit = CELL_COUNT + 1
    await bench.run(50)
    assert len(bench.owned) == CELL_COUNT
    bench.held_limit = CELL_COUNT
    assert dut.alloc_valid_o.value.to_unsigned() == 0
    assert dut.free_count_o.value.to_unsigned() == 0
    assert dut.high_water_o.value.to_unsigned() == CELL_COUNT
    await with_timeout(bench.drain(), 1, "ms")

    # A list of one cell is popped while a splice lands on it. With the
    # prefetch queues full, list 0 holds the rest of a long chain and list 1 a
    # single cell. Two allocations in a row start a pop of list 0 and then,
    # while that pop waits for its link, a pop of the single cell of list 1.
    # The third return is swept across the cycle of that second pop.
    bench.auto_messages = False

    def one_cell():
        for pool in bench.pool:
            if pool:
                return [pool.pop()]
        cells = bench.take_chain(1)
        if len(cells) > 1:
            bench.chains.append(Chain(cells[1:]))
        return cells[:1]

    met = 0
    for attempt in range(18):
        offset = attempt % 6
        second = 1 + attempt // 6
        bench.alloc_chance = 0.0
        bench.give_back(0, bench.take_chain(12))
        await bench.run(60)
        bench.give_back(1, one_cell())
        await bench.run(10)
        for cycle in range(8):
            bench.alloc_ready[0] = cycle in (0, second)
            if cycle == offset:
                bench.give_back(2, one_cell())
            await bench.step()
        await bench.run(20)
        bench.alloc_chance = 1.0
        await bench.wait_for(lambda: len(bench.owned) == CELL_COUNT, 200)
        met = int(dut.u_free.pop_meets_splice.value)
        if met:
            break
    dut._log.info("pop and splice met on a one-cell list after %d attempts", attempt + 1)
    assert met > 0

    # A chain goes back as soon as its last write is accepted, while the link
    # of its head still waits behind both ports' queued link writes. One port
    # writes even cells and the other odd ones, so both write every cycle. The
    # lists are empty and the prefetch queues hungry, so a pop reads that link
    # right after the splice unless the splice waits for the queued writes.
    bench.write_gap = 0
    bench.check_latency = False
    bench.read_chance = 0.0
    bench.garbage_tail_chance = 0.0
    for _ in range(4):
        bench.start_message(0, bench.take_chain(8, group=0))
        bench.start_message(1, bench.take_chain(12, group=1))
        pair = one_cell() + one_cell()
        await bench.wait_for(lambda: bench.message_chain[0] is None, 200)
        bench.start_message(0, pair, at_once=True)
        await bench.run(30)
        await bench.wait_for(lambda: len(bench.owned) == CELL_COUNT and not bench.busy(), 300)

    # The same for a read of a chain, tail first, right after its last write.
    # The cells are linked in a new order, so a stale link cannot pass.
    for _ in range(4):
        bench.start_message(1, bench.take_chain(8, group=1))
        chain = bench.start_message(0, list(reversed(bench.take_chain(8, group=0))))
        await bench.wait_for(lambda: chain in bench.chains, 200)
        bench.read_cells(chain, list(reversed(chain.cells)))
        await bench.wait_for(lambda: chain.reading == 0 and not bench.busy(), 300)
    bench.garbage_tail_chance = 0.2

    # Recovery
    bench.auto_messages = True
    bench.write_gap = 4
    bench.check_latency = True
    bench.return_chance = 0.5
    bench.single_return_chance = 0.05
    bench.read_chance = 0.3
    allocated = bench.allocated_cells
    await with_timeout(bench.run(3000), 1, "ms")
    assert bench.allocated_cells > allocated + 500
    assert dut.free_count_o.value.to_unsigned() > 0

    # Every cell from here on comes from the free lists, which stay nearly
    # empty because the bench takes every cell it can. Short chains often go
    # back as soon as their last write is accepted.
    bench.alloc_chance = 1.0
    bench.held_limit = CELL_COUNT
    bench.write_gap = 3
    bench.longest_message = 3
    bench.return_chance = 0.5
    bench.return_at_once_chance = 0.7
    allocated = bench.allocated_cells
    await with_timeout(bench.run(4000), 1, "ms")
    assert bench.allocated_cells > allocated + 1000
    await with_timeout(bench.drain(), 1, "ms")
    report(dut, bench)


async def exhaust(bench):
    """Take every cell with both ports, then settle with nothing outstanding."""
    bench.held_limit = CELL_COUNT
    bench.alloc_chance = 1.0
    await with_timeout(bench.wait_for(lambda: len(bench.owned) == CELL_COUNT, 12000), 1, "ms")
    await with_timeout(bench.drain(), 1, "ms")


def hold_unwritten(bench):
    """Keep the allocated cells that were never written as one-cell chains, to be returned unread."""
    for port in range(2):
        bench.chains.extend(Chain([cell]) for cell in bench.pool[port])
        bench.pool[port].clear()


async def fill_both_queues(bench):
    """Return eight held cells with both ports idle, so that both prefetch queues fill."""
    bench.alloc_chance = 0.0
    bench.give_back(2, bench.take_cells(8))
    await bench.wait_for(lambda: bench.dut.u_free.prefetch_full.value.to_unsigned() == 3, 100)
    assert bench.dut.free_count_o.value.to_unsigned() == 8


@cocotb.test()
async def idle_port_strands_no_cell(dut):
    """With one port idle, the other is handed every one of the 8,192 cells before a refusal.

    The idle port's prefetch queue fills and stays full. The busy port takes a
    cell in every cycle, first from the first-use range and later from the
    free lists, and must not be refused while a free cell waits in either
    queue. Both ports then allocate again once cells come back.
    """
    bench = Bench(dut, seed() + 50, held_limit=CELL_COUNT + 1)
    bench.alloc_chance = 0.0
    bench.write_chance = 1.0
    bench.write_gap = 3
    bench.read_chance = 0.05
    bench.return_chance = 0.0
    bench.single_return_chance = 0.0
    bench.idle_ports = {1}
    bench.check_refusals = True
    await bench.start()
    await bench.run(20)

    # Every cell from the first-use range
    bench.alloc_chance = 1.0
    await with_timeout(bench.wait_for(lambda: bench.refusals, 12000), 1, "ms")
    assert bench.port_cells == [CELL_COUNT, 0]
    assert bench.refusals[0][2] == 0
    await bench.run(4)
    assert dut.free_count_o.value.to_unsigned() == 0
    assert dut.high_water_o.value.to_unsigned() == CELL_COUNT
    assert dut.alloc_valid_o.value.to_unsigned() == 0

    # The last eight cells again, from the free lists, with the other port idle.
    # Cells not yet written stay with the bench until the last phase.
    bench.auto_messages = False
    await with_timeout(bench.drain(), 1, "ms")
    await fill_both_queues(bench)
    bench.idle_ports = {0}
    bench.held_limit = CELL_COUNT + 1
    bench.alloc_chance = 1.0
    taken = list(bench.port_cells)
    refusals = len(bench.refusals)
    await bench.wait_for(lambda: len(bench.refusals) > refusals, 100)
    assert bench.port_cells == [taken[0], taken[1] + 8]
    assert len(bench.owned) == CELL_COUNT
    await bench.run(4)
    assert dut.free_count_o.value.to_unsigned() == 0
    assert dut.high_water_o.value.to_unsigned() == CELL_COUNT

    # Cells come back and both ports allocate again
    hold_unwritten(bench)
    bench.auto_messages = True
    bench.idle_ports = set()
    bench.check_refusals = False
    bench.held_limit = CELL_COUNT
    bench.alloc_chance = 0.6
    bench.return_chance = 0.5
    bench.single_return_chance = 0.05
    bench.read_chance = 0.0
    taken = list(bench.port_cells)
    await with_timeout(bench.run(3000), 1, "ms")
    assert all(bench.port_cells[port] > taken[port] + 200 for port in range(2)), bench.port_cells
    await with_timeout(bench.drain(), 1, "ms")
    report(dut, bench)


@cocotb.test()
async def both_ports_take_the_last_cells(dut):
    """Both ports ask in the same cycles while only one prefetch queue holds the last cells.

    From an exhausted buffer eight cells come back and fill both queues. One
    port then takes cells alone until its own queue is empty and one to four
    cells wait in the other's. From there both ports ask in every cycle, and
    a port may be refused only when fewer cells are free than ports ask.
    """
    bench = Bench(dut, seed() + 51, held_limit=CELL_COUNT)
    bench.write_chance = 1.0
    bench.write_gap = 3
    bench.read_chance = 0.0
    bench.return_chance = 0.0
    bench.single_return_chance = 0.0
    await bench.start()
    await exhaust(bench)
    bench.auto_messages = False
    bench.check_refusals = True

    for busy in range(2):
        for left in range(1, 5):
            await fill_both_queues(bench)

            # The busy port alone down to the cells left in the idle port's queue
            bench.idle_ports = {1 - busy}
            bench.held_limit = CELL_COUNT - left
            bench.alloc_chance = 1.0
            await bench.wait_for(lambda: len(bench.owned) == CELL_COUNT - left, 50)
            bench.alloc_chance = 0.0
            await bench.run(3)
            assert dut.free_count_o.value.to_unsigned() == left

            # Both ports in every cycle until both are refused
            bench.idle_ports = set()
            bench.held_limit = CELL_COUNT
            taken = list(bench.port_cells)
            refusals = len(bench.refusals)
            first = bench.cycle + 1
            for cycle in range(first, first + left // 2 + 3):
                bench.alloc_at[cycle] = {0, 1}
            await bench.run(left // 2 + 4)
            assert len(bench.owned) == CELL_COUNT
            gained = [bench.port_cells[port] - taken[port] for port in range(2)]
            assert sum(gained) == left and min(gained) == left // 2, gained
            late = [entry for entry in bench.refusals[refusals:] if entry[0] >= first + 2]
            assert late and all(entry[2] == 0 for entry in late)

            # Cells for the next round
            hold_unwritten(bench)
            dut._log.info("busy port %d, %d left: cells taken %s", busy, left, gained)

    # Both ports carry on with returns
    bench.auto_messages = True
    bench.check_refusals = False
    bench.return_chance = 0.5
    bench.alloc_chance = 0.8
    await with_timeout(bench.run(2000), 1, "ms")
    await with_timeout(bench.drain(), 1, "ms")
    report(dut, bench)


# Frames at one beat per cycle, untagged: sample bytes, beats, and the cycles
# after the first beat at which the parser queues each cell write. Word k of
# the payload leaves the realigner with beat 4 + k, and a cell is written with
# its eighth word or with the last one.
def frame_timing(sample_bytes):
    beats = max(8, -(-(38 + sample_bytes) // 8))
    words = -(-sample_bytes // 8)
    writes = [4 + word for word in range(8, words, 8)] + [4 + words]
    return beats, writes


MIN_FRAME = frame_timing(20)
PAIR_FRAME = frame_timing(68)
TRIPLE_FRAME = frame_timing(136)
LONG_FRAME = frame_timing(1476)


class LineRate:
    """Both ports as the parser drives them at line rate, frames back to back."""

    def __init__(self, bench, kinds, offsets):
        self.kinds = kinds
        self.turn = [0] * NUM_PORTS_TB
        self.next_start = [bench.cycle + 40 + offset for offset in offsets]
        self.frames = 0
        self.starved = 0
        self.lowest_pool = CELL_COUNT

    def __call__(self, bench):
        for port in range(NUM_PORTS_TB):
            start = self.next_start[port]
            if bench.cycle + 1 < start:
                continue
            (beats, writes), drop = self.kinds[self.turn[port] % len(self.kinds)]
            self.turn[port] += 1
            self.next_start[port] = start + beats
            self.lowest_pool = min(self.lowest_pool, len(bench.pool[port]))
            if len(bench.pool[port]) < len(writes):
                self.starved += 1
                continue
            cells = bench.pool[port][:len(writes)]
            del bench.pool[port][:len(writes)]
            bench.start_message(port, cells, due=[start + 1 + w for w in writes], drop=drop)
            self.frames += 1


NUM_PORTS_TB = 2


async def use_every_cell(bench):
    """Write and return every cell once, so that all later cells come from the free lists."""
    bench.alloc_chance = 1.0
    bench.held_limit = CELL_COUNT
    bench.write_gap = 0
    bench.read_chance = 0.0
    bench.return_chance = 0.0
    bench.single_return_chance = 0.0
    bench.check_latency = False
    await with_timeout(bench.wait_for(lambda: len(bench.owned) == CELL_COUNT, 20000), 1, "ms")
    bench.auto_messages = False
    bench.alloc_chance = 0.0
    await with_timeout(bench.wait_for(lambda: not bench.busy(), 2000), 1, "ms")
    for port in range(NUM_PORTS_TB):
        for cell in bench.pool[port]:
            bench.chains.append(Chain([cell]))
        bench.pool[port].clear()
    bench.return_chance = 1.0
    bench.split_chance = 0.0
    await with_timeout(bench.wait_for(lambda: not bench.owned and not bench.busy(), 20000),
                       1, "ms")
    assert int(bench.dut.u_free.fresh_q.value) == CELL_COUNT


async def line_rate(dut, seed, kinds, cycles):
    """Line-rate writes on both ports with the returns and reads that such traffic can bring.

    Every chain of an accepted frame is dropped by the window, discarded by
    playout or read once in order and returned by unpack, on sources 2, 3
    and 4. Reads are held back now and then, so that a backlog is read at the
    full rate while the ports keep writing, and then every stream stops at
    once, so that the window and playout return chains back to back.
    """
    bench = Bench(dut, seed, held_limit=CELL_COUNT)
    await bench.start()
    await use_every_cell(bench)

    bench.check_latency = True
    bench.alloc_chance = 1.0
    bench.pool_limit = MAX_FRAME_CELLS + 4
    bench.held_limit = CELL_COUNT
    bench.garbage_tail_chance = 0.0
    bench.playout = True
    bench.read_gap = 0
    bench.read_request_chance = 1.0
    bench.discard_chance = 0.02
    bench.window_drop_chance = 0.2
    await bench.wait_for(lambda: all(len(pool) >= MAX_FRAME_CELLS for pool in bench.pool), 500)

    # Figures of the line-rate traffic alone
    bench.max_write_wait = 0
    bench.max_read_latency = 0
    bench.max_alloc_wait = 0
    bench.max_link_queue = [0] * NUM_PORTS_TB
    traffic = LineRate(bench, kinds, offsets=[0, bench.rng.randrange(8)])
    bench.schedule = traffic
    for _ in range(cycles // 1000):
        bench.read_hold_until = bench.cycle + 400
        await with_timeout(bench.run(600), 2, "ms")
        # Every stream stops at once and playout discards what it holds
        bench.discard_chance = 1.0
        bench.window_drop_chance = 1.0
        await with_timeout(bench.run(200), 2, "ms")
        bench.discard_chance = 0.02
        bench.window_drop_chance = 0.2
        await with_timeout(bench.run(200), 2, "ms")
    bench.schedule = None
    await with_timeout(bench.drain(), 1, "ms")
    report(dut, bench)
    dut._log.info("%d frames, parser write queue %s, drop queue %s, longest drop wait %d, "
                  "link-write queue %s, longest allocation wait %d, fewest pooled cells %d",
                  traffic.frames, bench.max_write_queue, bench.max_drop_queue,
                  bench.max_drop_wait, bench.max_link_queue, bench.max_alloc_wait,
                  traffic.lowest_pool)
    assert traffic.starved == 0, f"{traffic.starved} frames found no free cell"
    assert max(bench.max_write_queue) <= PARSER_WRITE_DEPTH
    assert max(bench.max_drop_queue) <= PARSER_DROP_DEPTH
    assert bench.max_write_wait <= MAX_WRITE_WAIT
    assert max(bench.max_link_queue) <= LINK_QUEUE_BOUND
    return bench


@cocotb.test()
async def line_rate_min_frames(dut):
    """Minimum frames back to back on both ports, alternately accepted and dropped."""
    kinds = [(MIN_FRAME, False), (MIN_FRAME, True)]
    bench = await line_rate(dut, seed() + 5, kinds, 4000)
    assert bench.checked_reads > 250


@cocotb.test()
async def line_rate_multi_cell_frames(dut):
    """Frames of two, three and 24 cells back to back, alternately accepted and dropped."""
    kinds = [(PAIR_FRAME, False), (PAIR_FRAME, True), (TRIPLE_FRAME, False),
             (TRIPLE_FRAME, True), (PAIR_FRAME, True), (LONG_FRAME, False),
             (TRIPLE_FRAME, True), (LONG_FRAME, True), (MIN_FRAME, True)]
    bench = await line_rate(dut, seed() + 6, kinds, 6000)
    assert bench.checked_reads > 100


# Payload protection. Cells are written with their code words, bits of the
# stored words are then inverted in the bank macros, and every read is checked
# against the outcome that the flips give under the specified code.
async def written_chains(bench, cells):
    """Chains written with random data and held, with at least the given number of cells."""
    bench.alloc_chance = 1.0
    bench.read_chance = 0.0
    bench.return_chance = 0.0
    bench.single_return_chance = 0.0
    bench.longest_message = 6
    await bench.start()
    await with_timeout(
        bench.wait_for(lambda: sum(len(c.cells) for c in bench.idle_chains()) >= cells, 5000),
        1, "ms")
    bench.auto_messages = False
    bench.alloc_chance = 0.0
    await bench.wait_for(lambda: not bench.busy(), 500)
    await bench.run(10)
    return list(bench.idle_chains())


async def read_back(bench, chains):
    for chain in chains:
        bench.read_cells(chain, list(chain.cells))
    await with_timeout(bench.wait_for(lambda: all(c.reading == 0 for c in chains), 5000),
                       1, "ms")


async def flip_bench(dut, offset, cells):
    """A bench holding written chains of at least `cells` cells, the chains and their cells in order."""
    bench = Bench(dut, seed() + offset)
    chains = await written_chains(bench, cells)
    return bench, chains, [cell for chain in chains for cell in chain.cells]


def random_data_bit(rng):
    return rng.randrange(ecc.DATA_BITS)


def random_check_bit(rng):
    return ecc.DATA_BITS + rng.randrange(ecc.CHECK_BITS)


@cocotb.test()
async def ecc_single_flips(dut):
    """One flipped bit in a word, data or check, is corrected and counted."""
    bench, chains, cells = await flip_bench(dut, 20, 120)
    rng = bench.rng

    # Every check bit and a spread of data bits, some cells with all four words hit
    flips = 0
    check_bit = 0
    for index, cell in enumerate(cells):
        words = range(CELL_WORDS) if index % 3 == 0 else [rng.randrange(CELL_WORDS)]
        for word in words:
            if index % 2:
                bit = ecc.DATA_BITS + check_bit % ecc.CHECK_BITS
                check_bit += 1
            else:
                bit = random_data_bit(rng)
            bench.flip(cell, word, [bit])
            flips += 1
    await read_back(bench, chains)
    report(dut, bench)
    assert bench.checked_reads == len(cells)
    assert bench.corrected_words == flips
    assert bench.uncorrectable_words == 0 and not bench.logged


@cocotb.test()
async def ecc_double_flips(dut):
    """Two flipped bits in one word poison that word alone and fill the log."""
    bench, chains, cells = await flip_bench(dut, 21, 60)
    rng = bench.rng

    # Data and data, data and check, check and check, in every word position
    expected = []
    for index, cell in enumerate(cells):
        kind = index % 3
        if kind == 0:
            bits = rng.sample(range(ecc.DATA_BITS), 2)
        elif kind == 1:
            bits = [random_data_bit(rng), random_check_bit(rng)]
        else:
            bits = [ecc.DATA_BITS + bit for bit in rng.sample(range(ecc.CHECK_BITS), 2)]
        word = index % CELL_WORDS
        bench.flip(cell, word, bits)
        expected.append((cell, word, ecc.flips_syndrome(bits)))
    await read_back(bench, chains)
    report(dut, bench)
    assert bench.checked_reads == len(cells)
    assert bench.uncorrectable_words == len(cells)
    assert bench.corrected_words == 0
    assert sorted(bench.logged) == sorted(expected)
    assert all(syndrome != 0 for _, _, syndrome in expected)


@cocotb.test()
async def ecc_several_bad_words(dut):
    """Several bad words in one cell: each is counted, and the lowest is logged."""
    bench, chains, cells = await flip_bench(dut, 22, 40)
    rng = bench.rng

    # A random pattern of clean, corrected and uncorrectable words in every cell
    expected_log = []
    corrected = 0
    uncorrectable = 0
    for cell in cells:
        pattern = [rng.choice(("clean", "single", "double")) for _ in range(CELL_WORDS)]
        if pattern.count("double") < 2:
            for word in rng.sample(range(CELL_WORDS), 2):
                pattern[word] = "double"
        lowest = None
        for word, kind in enumerate(pattern):
            if kind == "single":
                bench.flip(cell, word, [rng.randrange(ecc.CODE_BITS)])
                corrected += 1
            elif kind == "double":
                bits = rng.sample(range(ecc.CODE_BITS), 2)
                bench.flip(cell, word, bits)
                uncorrectable += 1
                if lowest is None:
                    lowest = (cell, word, ecc.flips_syndrome(bits))
        expected_log.append(lowest)

    # Clean cells in between, read in the same stream
    await read_back(bench, chains)
    report(dut, bench)
    assert bench.corrected_words == corrected
    assert bench.uncorrectable_words == uncorrectable
    assert bench.logged == expected_log

    # The same cells rewritten read clean again
    bench.auto_messages = True
    bench.alloc_chance = 0.0
    for chain in chains:
        bench.chains.remove(chain)
        bench.start_message(0, list(chain.cells))
        await bench.wait_for(lambda: not bench.busy(), 500)
    await bench.run(10)
    reads = bench.checked_reads
    await read_back(bench, list(bench.idle_chains()))
    assert bench.clean_reads >= len(cells)
    assert bench.corrected_words == corrected and bench.uncorrectable_words == uncorrectable
    assert bench.checked_reads - reads >= len(cells)


def queued_link(dut, cell):
    """True while a link write of the cell waits in either port's link-write queue."""
    for port in range(NUM_PORTS_TB):
        queue = dut.g_link_queue[port].u_queue
        valid = queue.entry_valid.value
        entries = queue.entry.value.to_unsigned()
        for slot in range(len(valid)):
            entry_id = (entries >> (2 * CELL_W * slot + CELL_W)) & (CELL_COUNT - 1)
            if (valid.to_unsigned() >> slot) & 1 and entry_id == cell:
                return True
    return False


@cocotb.test()
async def dropped_chain_with_queued_link(dut):
    """A dropped chain goes back while its links are queued, and a pop and a splice follow.

    Every cell but the eight in the prefetch queues is held, so the free lists
    are empty. Both ports write back to back and a read stream takes every
    other turn at the link port, so link writes wait in their queues. Port 0
    then writes a chain of two cells that its parser drops at once. Its tail
    carries a link to a held cell, as a parser may leave it, and that link
    write is still queued when the chain is taken. Within four cycles of the
    return port 1 returns one more cell, which is spliced onto that tail, and
    in half of the attempts the bench takes an allocation, so the refill pops
    the new head.

    Both links that a pop or splice could overtake point to cells the bench
    holds: the head's old link, and the tail's queued one that the splice
    must replace. A pop that follows either hands out a held cell, and every
    cell must still be handed out exactly once.
    """
    bench = Bench(dut, seed() + 30, held_limit=CELL_COUNT)
    bench.alloc_chance = 1.0
    bench.write_chance = 1.0
    bench.write_gap = 3
    bench.read_chance = 0.0
    bench.return_chance = 0.0
    bench.single_return_chance = 0.0
    bench.garbage_tail_chance = 0.0
    await bench.start()
    await with_timeout(bench.wait_for(lambda: len(bench.owned) == CELL_COUNT, 12000), 1, "ms")
    await with_timeout(bench.drain(), 1, "ms")

    bench.auto_messages = False
    bench.alloc_chance = 0.0
    bench.write_gap = 0
    bench.check_latency = False
    bench.read_gap = 0
    bench.read_request_chance = 1.0

    # In every other attempt the allocation comes in the cycle in which the
    # return is first offered or up to three cycles later. The others have no
    # allocation, because popping the tail while it is the last cell of its
    # list would let the splice skip its link. The extra cell is offered right
    # after the pair is taken, when we also note whether the tail's link write
    # is queued.
    def watch(state):
        def hook(bench):
            dropped = bench.drop_queue[0]
            if not state["offered"] and dropped and dropped[0][0].cells == state["pair"]:
                state["offered"] = True
                if state["offset"] is not None:
                    alloc_cycle = bench.cycle + 1 + state["offset"]
                    bench.alloc_at.setdefault(alloc_cycle, set()).add(0)
            taken = bench.last_return
            if taken is not None and taken[0] == bench.cycle and taken[2] == state["pair"]:
                state["queued"] = queued_link(dut, state["pair"][-1])
                bench.give_back(1, state["extra"])
        return hook

    hits = 0
    attempts = 16
    for attempt in range(attempts):
        # Prefetch queues full, free lists empty
        bench.alloc_chance = 1.0
        await bench.wait_for(lambda: len(bench.owned) == CELL_COUNT and not bench.busy(), 300)
        bench.alloc_chance = 0.0
        bench.give_back(2, bench.take_cells(8))
        await bench.run(60)
        assert dut.u_free.prefetch_full.value.to_unsigned() == 3
        assert dut.u_free.empty_q.value.to_unsigned() == 3

        # The pair is linked against its old order, so the head's old link
        # points to the held third cell, and so does the tail's new one
        first_cell, second_cell, third_cell = bench.take_cells(3, group=0)
        bench.chains.append(Chain([third_cell]))
        pair = [second_cell, first_cell]
        offset = attempt // 2 % 4 if attempt % 2 == 0 else None
        state = {"pair": pair, "extra": bench.take_cells(1, group=1), "offset": offset,
                 "offered": False, "queued": None}
        bench.schedule = watch(state)

        # Both ports back to back and a read stream, with the pair last on port 0
        first = bench.cycle + 2
        bench.start_message(0, bench.take_cells(4, group=0), due=list(range(first, first + 4)))
        bench.start_message(0, pair, due=[first + 4, first + 5], drop=True)
        tail_write = bench.message[0][-1]
        bench.message[0][-1] = (tail_write[0], True, third_cell, tail_write[3])
        bench.start_message(1, bench.take_cells(24, group=1), due=list(range(first, first + 24)))
        reads = bench.take_cells(24, group=1)
        read_chain = Chain(reads)
        bench.chains.append(read_chain)
        bench.read_cells(read_chain, reads)
        await bench.wait_for(lambda: state["queued"] is not None, 300)
        hits += state["queued"]
        await bench.wait_for(lambda: not bench.busy(), 300)
        bench.schedule = None

    # Every cell goes out once more, none twice
    bench.alloc_chance = 1.0
    await with_timeout(bench.wait_for(lambda: len(bench.owned) == CELL_COUNT, 2000), 1, "ms")
    await bench.run(20)
    assert dut.free_count_o.value.to_unsigned() == 0
    assert dut.alloc_valid_o.value.to_unsigned() == 0
    dut._log.info("tail link still queued when the pair was taken in %d of %d attempts",
                  hits, attempts)
    assert hits >= attempts // 2


# Fragment joins. The bench stands in for the reassembly unit: it holds
# written fragments, links each one's tail to the next one's head with the
# tail's byte count, and gives the joined message back on its own source.
MAX_MSG_CELLS = 543
JOIN_WAIT_BOUND = 8


async def written_fragments(bench, cells, longest):
    """Written one-fragment chains, held by the bench, with at least the given number of cells."""
    bench.longest_message = longest
    bench.garbage_tail_chance = 0.3
    chains = await written_chains(bench, cells)
    for chain in chains:
        bench.chains.remove(chain)
    return chains


def join_message(bench, fragments, counts):
    """Queue the joins of fragments into one message, the tail counts taken in turn."""
    for index, (fragment, following) in enumerate(zip(fragments, fragments[1:])):
        count = counts[index % len(counts)]
        bench.join_queue.append((fragment.cells[-1], following.cells[0], count))
    message = Chain([cell for fragment in fragments for cell in fragment.cells])
    bench.chains.append(message)
    return message


@cocotb.test()
async def joined_chains(dut):
    """Joins with every byte count, read back from head to tail and returned on the new source.

    Port links must read back 64 bytes and every join its own count. Each
    message is then returned whole by the reassembly source, up to the largest
    message of 543 cells, and every cell must later be handed out once.
    """
    bench = Bench(dut, seed() + 40, held_limit=CELL_COUNT)
    bench.check_latency = False
    fragments = await written_fragments(bench, 1400, 12)
    bench.read_gap = 0
    bench.read_request_chance = 1.0

    # Every count from 1 to 64 on short messages
    counts = list(range(1, CELL_BYTES + 1))
    bench.rng.shuffle(counts)
    messages = []
    taken = 0
    while taken < 70:
        part = fragments[:bench.rng.randint(2, 5)]
        del fragments[:len(part)]
        messages.append(join_message(bench, part, counts[taken % 64:] + counts[:taken % 64]))
        taken += len(part) - 1

    # The largest message, and one just past 255 cells
    for length in (MAX_MSG_CELLS, 300):
        part = []
        while sum(len(f.cells) for f in part) < length:
            part.append(fragments.pop(0))
        surplus = sum(len(f.cells) for f in part) - length
        if surplus:
            last = part[-1]
            keep = len(last.cells) - surplus
            assert keep > 0
            fragments.append(Chain(last.cells[keep:]))
            part[-1] = Chain(last.cells[:keep])
        messages.append(join_message(bench, part, [bench.rng.randint(1, CELL_BYTES)]))
        assert len(messages[-1].cells) == length
    await with_timeout(bench.wait_for(lambda: not bench.join_queue and bench.join is None,
                                      4000), 1, "ms")

    # Read every message in link order, each read checking next and byte count
    for message in messages:
        bench.read_cells(message, list(message.cells))
    await with_timeout(bench.wait_for(lambda: all(m.reading == 0 for m in messages), 20000),
                       2, "ms")
    assert set(bench.checked_counts) == set(range(1, CELL_BYTES + 1)), sorted(bench.checked_counts)
    assert bench.checked_counts[CELL_BYTES] > 500
    dut._log.info("%d joins, longest wait %d cycles, byte counts read %s", bench.joins_done,
                  bench.max_join_wait, len(bench.checked_counts))

    # Whole messages back on the reassembly source, the rest of the cells elsewhere
    for message in messages:
        bench.chains.remove(message)
        bench.give_back(RETURN_REASSEMBLY, message.cells)
        await bench.wait_for(lambda: bench.returns[RETURN_REASSEMBLY] is None, 200)
        assert bench.last_return[1:] == (RETURN_REASSEMBLY, message.cells)
    bench.chains.extend(fragments)
    for port in range(NUM_PORTS_TB):
        bench.chains.extend(Chain([cell]) for cell in bench.pool[port])
        bench.pool[port].clear()
    bench.return_sources = [2, 3, 4]
    bench.return_chance = 1.0
    await with_timeout(bench.wait_for(lambda: not bench.owned and not bench.busy(), 20000),
                       1, "ms")

    # Every cell out once more, down the spliced messages
    bench.alloc_chance = 1.0
    await with_timeout(bench.wait_for(lambda: len(bench.owned) == CELL_COUNT, 20000), 1, "ms")
    await bench.run(20)
    assert dut.free_count_o.value.to_unsigned() == 0


@cocotb.test()
async def join_lands_in_write_cycle(dut):
    """A join is taken in the cycle it wins the link port, and a read right after sees it."""
    bench = Bench(dut, seed() + 41)
    fragments = await written_fragments(bench, 40, 3)
    bench.read_gap = 0
    bench.read_request_chance = 1.0
    seen = 0
    for first, second in zip(fragments, fragments[1:]):
        count = bench.rng.randint(1, CELL_BYTES)
        bench.join_queue.append((first.cells[-1], second.cells[0], count))
        done = bench.joins_done
        await bench.wait_for(lambda: bench.joins_done > done, 50)

        # The link RAM write was checked in the sampling after the handshake.
        # The read goes in on the next cycle.
        assert bench.join_landed is not None
        reader = Chain([first.cells[-1]])
        bench.chains.append(reader)
        bench.read_cells(reader, list(reader.cells))
        await bench.wait_for(lambda: reader.reading == 0, 100)
        bench.chains.remove(reader)
        seen += 1
    assert bench.checked_counts and sum(bench.checked_counts.values()) >= seen
    assert bench.max_join_wait <= JOIN_WAIT_BOUND


async def join_bursts(dut, seed_value, burst_chance):
    """Line-rate one-cell fragments with bursts of joins, returning the bench and the traffic."""
    bench = Bench(dut, seed_value, held_limit=CELL_COUNT)
    await bench.start()
    await use_every_cell(bench)

    # Cells of the fragments that the joins link, held apart from the traffic
    bench.alloc_chance = 1.0
    bench.pool_limit = 40
    await bench.wait_for(lambda: all(len(pool) >= 32 for pool in bench.pool), 500)
    held = []
    for port in range(NUM_PORTS_TB):
        held += bench.pool[port][:32]
        del bench.pool[port][:32]

    bench.check_latency = True
    bench.pool_limit = 1
    bench.garbage_tail_chance = 0.0
    bench.playout = True
    bench.read_gap = 0
    bench.read_request_chance = 1.0
    bench.discard_chance = 0.02
    bench.window_drop_chance = 0.2
    bench.max_alloc_wait = 0
    traffic = LineRate(bench, [(MIN_FRAME, False), (MIN_FRAME, False), (MIN_FRAME, True)],
                       offsets=[0, bench.rng.randrange(8)])
    bursts = [0]
    messages = [held[:32], held[32:]]

    def schedule(bench):
        traffic(bench)
        if not bench.join_queue and bench.join is None and bench.rng.random() < burst_chance:
            order = list(held)
            bench.rng.shuffle(order)
            messages[:] = [order[:32], order[32:]]
            for message in messages:
                for cell, following in zip(message, message[1:]):
                    bench.join_queue.append((cell, following, bench.rng.randint(1, CELL_BYTES)))
            bursts[0] += 1

    bench.schedule = schedule
    await with_timeout(bench.run(5000), 2, "ms")
    bench.schedule = None
    await with_timeout(bench.wait_for(lambda: not bench.join_queue and bench.join is None,
                                      1000), 1, "ms")

    # The two messages of the last burst go back on the reassembly source
    for message in messages:
        bench.give_back(RETURN_REASSEMBLY, message)
        await bench.wait_for(lambda: bench.returns[RETURN_REASSEMBLY] is None, 200)
        assert bench.last_return[1:] == (RETURN_REASSEMBLY, message)
    await with_timeout(bench.drain(), 1, "ms")
    report(dut, bench)
    dut._log.info("%d frames, %d join bursts, %d joins, longest join wait %d, longest "
                  "allocation wait %d, fewest pooled cells %d", traffic.frames, bursts[0],
                  bench.joins_done, bench.max_join_wait, bench.max_alloc_wait,
                  traffic.lowest_pool)
    return bench, traffic, bursts[0]


@cocotb.test()
async def join_burst_at_line_rate(dut):
    """Bursts of 62 joins beside one-cell fragments on both ports at line rate.

    Two messages of 32 one-cell fragments completing together give 62 joins
    in a row. Each port holds at most one cell beyond its prefetch queue, so a
    queue that the joins starved would drop a frame at once. Reads run at full
    rate and every chain is returned, so pops, splices, joins and reads all
    compete for the link port.
    """
    bench, traffic, bursts = await join_bursts(dut, seed() + 42, 0.02)
    assert bursts >= 20
    assert traffic.starved == 0, f"{traffic.starved} frames found no free cell"
    assert bench.max_write_wait <= MAX_WRITE_WAIT
