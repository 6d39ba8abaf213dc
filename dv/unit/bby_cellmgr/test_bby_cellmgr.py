"""Tests of bby_cellmgr against the shadow model in cellmgr_bench."""
import cocotb
from cocotb.triggers import with_timeout

from cellmgr_bench import CELL_COUNT, Bench, Chain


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


@cocotb.test()
async def stress_traffic(dut):
    """Writes at nearly three times and reads at twice the specified rate, with many returns."""
    bench = Bench(dut, seed() + 1)
    bench.write_gap = 3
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
