"""Random client and link port around the free-list harness with its assertions on."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, with_timeout

CELL_COUNT = 8192
CELL_W = 13
CHAIN_LEN_W = 10
CHAIN_W = 2 * CELL_W + CHAIN_LEN_W
RETURN_PORTS = 6
LINK_LATENCY = 3
LINK_LEVEL_W = 3
MAX_CHAIN = 24


def pack_chain(head, tail, length):
    return (head << (CELL_W + CHAIN_LEN_W)) | (tail << CHAIN_LEN_W) | length


def resolved(signal):
    """Integer of a vector whose unused parts may be unknown (queue storage is not reset)."""
    return int("".join(c if c in "01" else "0" for c in str(signal.value)), 2)


def bits(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class FreeBench:
    def __init__(self, dut, seed, tracked):
        self.dut = dut
        self.rng = random.Random(seed)
        self.tracked = tracked
        self.held = []
        self.held_set = set()
        self.link = {}
        self.offers = [None] * RETURN_PORTS
        self.pops = [None] * (LINK_LATENCY + 1)
        self.alloc_chance = [0.9, 0.9]
        self.return_chance = 0.1
        self.single_chance = 0.3
        self.grant_chance = 0.8
        self.keep_cells = 0
        self.return_budget = -1
        self.allocated = 0
        self.returned = 0
        self.tracked_returns = 0
        self.borrowed_second = 0
        self.borrowed_last = 0
        self.borrowed_beside_owner = 0
        self.errors = []

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.tracked_cell_i.value = self.tracked
        dut.alloc_ready_i.value = 0
        dut.ret_valid_i.value = 0
        dut.ret_chain_i.value = 0
        dut.ret_tracked_i.value = 0
        dut.ret_tracked_position_i.value = 0
        dut.link_owed_i.value = 0
        dut.link_done_i.value = 0
        dut.pop_grant_i.value = 0
        dut.splice_grant_i.value = 0
        dut.link_rdata_i.value = 0
        dut.high_water_clear_i.value = 0
        cocotb.start_soon(Clock(dut.clk_i, 1666, unit="ps").start())
        await ClockCycles(dut.clk_i, 4)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def make_offer(self):
        """Chain of held cells not offered yet, with its links written."""
        if self.return_budget == 0:
            return None
        self.return_budget -= 1
        offered = {cell for offer in self.offers if offer for cell in offer}
        free = [cell for cell in self.held if cell not in offered]
        room = len(free) - self.keep_cells
        if room <= 0:
            return None
        if self.rng.random() < self.single_chance:
            length = 1
        else:
            length = self.rng.randint(1, min(MAX_CHAIN, room))
        cells = self.rng.sample(free, length)
        if self.tracked in free and self.tracked not in cells and self.rng.random() < 0.05:
            cells[self.rng.randrange(length)] = self.tracked
        for here, there in zip(cells, cells[1:]):
            self.link[here] = there
        return cells

    def drive(self, state):
        dut = self.dut
        rng = self.rng

        dut.alloc_ready_i.value = sum(int(rng.random() < self.alloc_chance[p]) << p for p in range(2))

        valid = chains = tracked = positions = 0
        for source in range(RETURN_PORTS):
            if self.offers[source] is None and rng.random() < self.return_chance:
                self.offers[source] = self.make_offer()
            cells = self.offers[source]
            if cells:
                valid |= 1 << source
                chains |= pack_chain(cells[0], cells[-1], len(cells)) << (source * CHAIN_W)
                if self.tracked in cells:
                    tracked |= 1 << source
                    positions |= cells.index(self.tracked) << (source * CHAIN_LEN_W)
        dut.ret_valid_i.value = valid
        dut.ret_chain_i.value = chains
        dut.ret_tracked_i.value = tracked
        dut.ret_tracked_position_i.value = positions

        owed = sum(rng.randrange(3) << (p * LINK_LEVEL_W) for p in range(2))
        dut.link_owed_i.value = owed
        dut.link_done_i.value = rng.randrange(4)
        dut.high_water_clear_i.value = int(rng.random() < 0.01)

        pop_grant = splice_grant = 0
        if rng.random() < self.grant_chance:
            if state["pop_request"] and state["splice_request"]:
                if rng.random() < 0.5:
                    pop_grant = 1
                else:
                    splice_grant = 1
            elif state["pop_request"]:
                pop_grant = 1
            elif state["splice_request"]:
                splice_grant = 1
        dut.pop_grant_i.value = pop_grant
        dut.splice_grant_i.value = splice_grant

        # The link is read when the pop is granted, ahead of any later write to it
        reading = self.pops[LINK_LATENCY - 1]
        dut.link_rdata_i.value = rng.randrange(CELL_COUNT) if reading is None else reading
        read_now = self.link.get(state["pop_cell"], rng.randrange(CELL_COUNT)) if pop_grant else None
        self.pops = [read_now] + self.pops[:-1]
        if splice_grant:
            self.link[state["splice_tail"]] = state["splice_head"]

    def settle(self):
        """Transfers that happen on the coming clock edge."""
        dut = self.dut
        valid = int(dut.alloc_valid_o.value)
        ready = int(dut.alloc_ready_i.value)
        cells = resolved(dut.alloc_cell_o)
        own = int(dut.own_waiting.value)
        second = int(dut.source_second.value)
        taken = valid & ready
        for port in range(2):
            if (taken >> port) & 1 and not (own >> port) & 1:
                if (second >> port) & 1:
                    self.borrowed_second += 1
                    self.borrowed_beside_owner += int(taken == 3)
                else:
                    self.borrowed_last += 1
        for port in range(2):
            if (taken >> port) & 1:
                cell = bits(cells, port, CELL_W)
                if cell in self.held_set:
                    self.errors.append(f"cell {cell} allocated while the client holds it")
                self.held.append(cell)
                self.held_set.add(cell)
                self.allocated += 1
        ret_ready = int(dut.ret_ready_o.value)
        for source in range(RETURN_PORTS):
            if (ret_ready >> source) & 1:
                cells = self.offers[source]
                if self.tracked in cells:
                    self.tracked_returns += 1
                for cell in cells:
                    self.held.remove(cell)
                    self.held_set.discard(cell)
                self.returned += len(cells)
                self.offers[source] = None

    async def run(self, cycles):
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
            free = int(dut.free_count_o.value)
            if free != CELL_COUNT - len(self.held):
                self.errors.append(f"free count {free} with {len(self.held)} cells held")
            state = {
                "pop_request": int(dut.pop_request_o.value),
                "pop_cell": resolved(dut.pop_cell_o),
                "splice_request": int(dut.splice_request_o.value),
                "splice_tail": resolved(dut.splice_tail_o),
                "splice_head": resolved(dut.splice_head_o),
            }
            self.drive(state)
            await ReadOnly()
            self.settle()
        assert not self.errors, self.errors[:5]


@cocotb.test()
async def churn(dut):
    """Fill the buffer from the first-use range, then return and allocate at random."""
    seed = int(cocotb.RANDOM_SEED)
    bench = FreeBench(dut, seed, random.Random(seed).randrange(64))
    await bench.start()
    bench.return_chance = 0.02
    await with_timeout(bench.run(4500), 1, "ms")
    bench.return_chance = 0.08
    await with_timeout(bench.run(5000), 1, "ms")
    # Both queues fill while the ports rest, then one busy port drains its own
    # queue and borrows from the other port's queue
    for _ in range(60):
        bench.alloc_chance = [0.0, 0.0]
        await with_timeout(bench.run(bench.rng.randrange(8, 20)), 1, "ms")
        bench.alloc_chance = bench.rng.choice([[1.0, 0.2], [0.2, 1.0]])
        await with_timeout(bench.run(bench.rng.randrange(10, 30)), 1, "ms")
    dut._log.info("%d allocated, %d returned, tracked cell %d returned %d times",
                  bench.allocated, bench.returned, bench.tracked, bench.tracked_returns)
    dut._log.info("borrowed: %d second cells (%d beside the owner), %d last cells",
                  bench.borrowed_second, bench.borrowed_beside_owner, bench.borrowed_last)
    assert bench.tracked_returns > 0
    assert bench.borrowed_second > 0 and bench.borrowed_beside_owner > 0 and bench.borrowed_last > 0


@cocotb.test()
async def nearly_empty(dut):
    """Hold almost every cell and trade single cells, so that a one-cell list is popped and spliced at once."""
    seed = int(cocotb.RANDOM_SEED) + 1
    bench = FreeBench(dut, seed, random.Random(seed).randrange(CELL_COUNT))
    await bench.start()
    bench.return_chance = 0.0
    bench.alloc_chance = [1.0, 1.0]
    await with_timeout(bench.run(8400), 1, "ms")
    assert int(dut.free_count_o.value) == 0
    bench.return_chance = 0.3
    bench.single_chance = 1.0
    # Eight returned cells refill the prefetch queues, the next ones stay on the lists
    for _ in range(40):
        bench.alloc_chance = [0.0, 0.0]
        bench.grant_chance = bench.rng.choice([0.0, 0.5])
        bench.return_budget = bench.rng.randrange(9, 13)
        await with_timeout(bench.run(bench.rng.randrange(50, 70)), 1, "ms")
        # With one port asking, the other port's last cell is taken
        bench.alloc_chance = bench.rng.choice([[1.0, 1.0], [1.0, 0.3], [0.3, 1.0]])
        bench.grant_chance = 0.8
        bench.return_budget = 0
        await with_timeout(bench.run(bench.rng.randrange(4, 12)), 1, "ms")
    meets = int(dut.u_free.pop_meets_splice.value)
    dut._log.info("%d allocated, %d returned, %d pops met a splice", bench.allocated, bench.returned, meets)
    dut._log.info("borrowed: %d second cells (%d beside the owner), %d last cells",
                  bench.borrowed_second, bench.borrowed_beside_owner, bench.borrowed_last)
    assert meets > 0
    assert bench.borrowed_last > 0
