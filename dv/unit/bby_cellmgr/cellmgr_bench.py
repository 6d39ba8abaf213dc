"""Cycle-level bench of bby_cellmgr with a shadow model of cells, links and ownership."""
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import ecc

CELL_COUNT = 8192
CELL_W = 13
CELL_DATA_W = 512
CHAIN_LEN_W = 10
CHAIN_W = 2 * CELL_W + CHAIN_LEN_W
CELL_WORDS = ecc.CELL_WORDS
CODE_W = ecc.CODE_BITS
WRITE_W = 2 * CELL_W + 1 + CELL_WORDS * CODE_W
ECC_LOG_W = 1 + 12 + 2 + ecc.CHECK_BITS
NUM_PORTS = 2
RETURN_PORTS = 6
RETURN_REASSEMBLY = 5
MAX_FRAME_CELLS = 24
LINK_BYTES_W = 7
CELL_BYTES = 64
JOIN_W = 2 * CELL_W + LINK_BYTES_W
MAX_READ_LATENCY = 18
MAX_WRITE_WAIT = 4
STALL_LIMIT = 2000
MACRO_DEPTH = 2048
MACRO_WIDTH = 39


def pack_write(cell, has_next, following, data):
    word = cell
    word = (word << 1) | int(has_next)
    word = (word << CELL_W) | following
    for code in reversed(ecc.encode_cell(data)):
        word = (word << CODE_W) | code
    return word


def pack_join(cell, following, count):
    return (cell << (CELL_W + LINK_BYTES_W)) | (following << LINK_BYTES_W) | count


def word_outcome(flips):
    """Expected decode of one word from the code word bits flipped in the RAM."""
    if not flips:
        return "clean", 0
    if len(flips) == 1:
        return "corrected", ecc.flips_syndrome(flips)
    return "uncorrectable", ecc.flips_syndrome(flips)


def pack_chain(cells):
    return (cells[0] << (CELL_W + CHAIN_LEN_W)) | (cells[-1] << CHAIN_LEN_W) | len(cells)


def known_field(value, low, width, what):
    """Bits [low +: width] of a signal value, which must hold no X or Z."""
    text = str(value)
    start = len(text) - low - width
    bits = text[start:start + width]
    assert set(bits) <= {"0", "1"}, f"{what} is {bits}"
    return int(bits, 2)


class Chain:
    """Cells of one message held by the bench, head first."""

    def __init__(self, cells):
        self.cells = cells
        self.reading = 0
        self.returning = False
        self.at_once = False
        self.drop_due = None
        self.filed = 0
        self.read_done = False


class Bench:
    def __init__(self, dut, seed, held_limit=512):
        self.dut = dut
        self.rng = random.Random(seed)
        self.held_limit = held_limit
        self.cycle = 0
        self.last_progress = 0

        # Shadow state
        self.owned = set()
        self.pool = [[] for _ in range(NUM_PORTS)]
        self.memory = {}
        self.links = {}
        self.link_bytes = {}
        self.chains = []
        self.high_water = 0
        self.held_last = 0
        self.checked_reads = 0
        self.checked_counts = {}
        self.returned_cells = 0
        self.allocated_cells = 0
        self.max_read_latency = 0

        # Code word bits flipped in the RAM, by cell and word, and the decode
        # outcomes seen
        self.flips = {}
        self.clean_reads = 0
        self.corrected_words = 0
        self.uncorrectable_words = 0
        self.logged = []

        # Knobs, changed by the tests
        self.alloc_chance = 0.6
        self.write_chance = 0.7
        self.read_chance = 0.3
        self.return_chance = 0.05
        self.single_return_chance = 0.01
        self.split_chance = 0.3
        self.garbage_tail_chance = 0.2
        self.clear_chance = 0.002
        self.return_at_once_chance = 0.0
        self.longest_message = MAX_FRAME_CELLS
        self.write_gap = 4
        self.read_gap = 2
        self.check_latency = True
        self.check_write_wait = True
        self.auto_messages = True
        self.last_write = [-100] * NUM_PORTS
        self.last_read = -100
        self.read_request_chance = 0.8
        self.write_wait = [0] * NUM_PORTS
        self.max_write_wait = 0
        self.return_sources = list(range(RETURN_PORTS))
        self.read_at_once = False
        self.pool_limit = None
        self.schedule = None

        # Allocations forced on chosen cycles, by cycle, each a set of ports,
        # and the last chain return taken
        self.alloc_at = {}
        self.last_return = None

        # Ports that never ask unless forced, cells handed to each port, and
        # every refusal as (cycle, port, free count, ports asking). With
        # check_refusals set, a port may be refused only when fewer cells are
        # free than ports ask.
        self.idle_ports = set()
        self.port_cells = [0] * NUM_PORTS
        self.refusals = []
        self.check_refusals = False

        # Playout-like use of written chains: each is read once in order and
        # then returned, or discarded unread, as unpack and playout do
        self.playout = False
        self.playout_delay = 0
        self.read_hold_until = 0
        self.discard_chance = 0.0
        self.window_drop_chance = 0.0
        self.window_drops = deque()

        # Parser queues as the cell manager drives them, for line-rate tests
        self.message_due = [deque() for _ in range(NUM_PORTS)]
        self.drop_queue = [deque() for _ in range(NUM_PORTS)]
        self.max_write_queue = [0] * NUM_PORTS
        self.max_drop_queue = [0] * NUM_PORTS
        self.max_drop_wait = 0
        self.alloc_wait = [0] * NUM_PORTS
        self.max_alloc_wait = 0
        self.max_link_queue = [0] * NUM_PORTS

        # Drives of the current cycle
        self.alloc_ready = [False] * NUM_PORTS
        self.write = [None] * NUM_PORTS
        self.message = [deque() for _ in range(NUM_PORTS)]
        self.message_chain = [None] * NUM_PORTS
        self.frame_chains = [deque() for _ in range(NUM_PORTS)]
        self.next_length = [None] * NUM_PORTS
        self.read_request = None
        self.read_queue = deque()
        self.expected = deque()
        self.returns = [None] * RETURN_PORTS
        self.clear = False

        # Joins as the reassembly unit drives them, with the cycle each was
        # offered and the write the link RAM must see one cycle after it lands
        self.join = None
        self.join_queue = deque()
        self.join_offered = 0
        self.join_landed = None
        self.joins_done = 0
        self.max_join_wait = 0

    # Reset and clock

    async def start(self, reset_cycles=4):
        self.dut._log.info("starting bench")
        cocotb.start_soon(Clock(self.dut.clk_i, 2, unit="ns").start())
        self.idle_inputs()
        self.dut.rst_ni.value = 0
        await ClockCycles(self.dut.clk_i, reset_cycles)
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1

    def idle_inputs(self):
        dut = self.dut
        dut.alloc_ready_i.value = 0
        dut.wr_valid_i.value = 0
        dut.wr_i.value = 0
        dut.rd_req_valid_i.value = 0
        dut.rd_req_cell_i.value = 0
        dut.ret_valid_i.value = 0
        dut.ret_chain_i.value = 0
        dut.high_water_clear_i.value = 0
        dut.join_valid_i.value = 0
        dut.join_i.value = 0

    def apply(self):
        dut = self.dut
        dut.alloc_ready_i.value = sum(int(r) << p for p, r in enumerate(self.alloc_ready))
        wr_valid = 0
        wr_word = 0
        for port, write in enumerate(self.write):
            if write is not None:
                wr_valid |= 1 << port
                wr_word |= pack_write(*write) << (port * WRITE_W)
        dut.wr_valid_i.value = wr_valid
        dut.wr_i.value = wr_word
        dut.rd_req_valid_i.value = int(self.read_request is not None)
        dut.rd_req_cell_i.value = self.read_request[0] if self.read_request is not None else 0
        ret_valid = 0
        ret_word = 0
        for source, chain in enumerate(self.returns):
            if chain is not None:
                ret_valid |= 1 << source
                ret_word |= pack_chain(chain.cells) << (source * CHAIN_W)
        dut.ret_valid_i.value = ret_valid
        dut.ret_chain_i.value = ret_word
        dut.high_water_clear_i.value = int(self.clear)
        dut.join_valid_i.value = int(self.join is not None)
        dut.join_i.value = pack_join(*self.join) if self.join is not None else 0

    # One cycle: drive after the rising edge, sample at the falling edge

    async def step(self):
        self.apply()
        await FallingEdge(self.dut.clk_i)
        self.sample()
        self.plan()
        await RisingEdge(self.dut.clk_i)
        self.cycle += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def busy(self):
        return (any(w is not None for w in self.write) or self.read_request is not None
                or any(r is not None for r in self.returns) or self.expected
                or self.join is not None or self.join_queue
                or self.read_queue or any(self.message) or any(self.drop_queue)
                or any(self.frame_chains) or self.window_drops)

    def sample(self):
        dut = self.dut
        alloc_valid = dut.alloc_valid_o.value.to_unsigned()
        alloc_cells = dut.alloc_cell_o.value
        wr_ready = dut.wr_ready_o.value.to_unsigned()
        rd_req_ready = int(dut.rd_req_ready_o.value)
        rd_rsp_valid = int(dut.rd_rsp_valid_o.value)
        ret_ready = dut.ret_ready_o.value.to_unsigned()
        free_count = dut.free_count_o.value.to_unsigned()
        high_water = dut.high_water_o.value.to_unsigned()
        corrected = dut.ecc_corrected_o.value.to_unsigned()
        uncorrectable = dut.ecc_uncorrectable_o.value.to_unsigned()
        log_valid = int(dut.ecc_log_valid_o.value)

        # Occupancy seen from outside, before this cycle's transfers
        held = len(self.owned)
        held_before = held
        assert free_count + held == CELL_COUNT, (
            f"cycle {self.cycle}: free count {free_count} with {held} cells held")
        assert high_water == self.high_water, (
            f"cycle {self.cycle}: high water {high_water}, model {self.high_water}")

        progress = False
        self.measure_parser_queues(ret_ready)

        # Allocation
        asking = sum(self.alloc_ready)
        for port in range(NUM_PORTS):
            if self.alloc_ready[port] and not (alloc_valid >> port) & 1:
                self.refusals.append((self.cycle, port, free_count, asking))
                if self.check_refusals:
                    assert free_count < asking, (
                        f"cycle {self.cycle}: port {port} refused with {free_count} cells free "
                        f"and {asking} ports asking")
        for port in range(NUM_PORTS):
            if self.alloc_ready[port] and (alloc_valid >> port) & 1:
                cell = known_field(alloc_cells, port * CELL_W, CELL_W, f"cell allocated to port {port}")
                assert cell not in self.owned, f"cycle {self.cycle}: cell {cell} handed out twice"
                self.owned.add(cell)
                self.pool[port].append(cell)
                self.allocated_cells += 1
                self.port_cells[port] += 1
                self.alloc_wait[port] = 0
                progress = True

        # Cell writes, each accepted within a few cycles at the specified rate
        for port in range(NUM_PORTS):
            write = self.write[port]
            if write is not None:
                self.write_wait[port] += 1
                self.max_write_wait = max(self.max_write_wait, self.write_wait[port])
                if self.check_latency and self.check_write_wait:
                    assert self.write_wait[port] <= MAX_WRITE_WAIT, (
                        f"cycle {self.cycle}: port {port} write waited {self.write_wait[port]} cycles")
            if write is not None and (wr_ready >> port) & 1:
                self.write_wait[port] = 0
                cell, has_next, following, data = write
                self.memory[cell] = data
                self.flips.pop(cell, None)
                if has_next:
                    self.links[cell] = following
                    self.link_bytes[cell] = CELL_BYTES
                else:
                    self.links.pop(cell, None)
                    self.link_bytes.pop(cell, None)
                self.write[port] = None
                self.last_write[port] = self.cycle
                if self.frame_chains[port]:
                    self.frame_chains[port][0][1] -= 1
                    if self.frame_chains[port][0][1] == 0:
                        self.finish_chain(port, self.frame_chains[port].popleft()[0])
                elif not self.message[port]:
                    chain = self.message_chain[port]
                    self.message_chain[port] = None
                    self.finish_chain(port, chain)
                progress = True

        # Read requests and responses
        if self.read_request is not None and rd_req_ready:
            cell, chain = self.read_request
            flips = {word: set(bits) for word, bits in self.flips.get(cell, {}).items()}
            self.expected.append((cell, chain, self.memory[cell], self.links.get(cell), self.cycle,
                                  flips, self.link_bytes.get(cell)))
            self.read_request = None
            self.last_read = self.cycle
            progress = True
        if rd_rsp_valid:
            assert self.expected, f"cycle {self.cycle}: read response without a request"
            rsp = dut.rd_rsp_o.value
            cell, chain, data, following, issued, flips, count = self.expected.popleft()
            self.check_decode(cell, data, flips, rsp, corrected, uncorrectable, log_valid)
            if following is not None:
                got = known_field(rsp, CELL_DATA_W + CELL_WORDS + LINK_BYTES_W, CELL_W,
                                  f"link of cell {cell}")
                assert got == following, (
                    f"cycle {self.cycle}: link of cell {cell} is {got}, expected {following}")
                got = known_field(rsp, CELL_DATA_W + CELL_WORDS, LINK_BYTES_W,
                                  f"byte count of cell {cell}")
                assert got == count, (
                    f"cycle {self.cycle}: cell {cell} holds {got} bytes, expected {count}")
                self.checked_counts[count] = self.checked_counts.get(count, 0) + 1
            latency = self.cycle - issued
            self.max_read_latency = max(self.max_read_latency, latency)
            if self.check_latency:
                assert latency <= MAX_READ_LATENCY, (
                    f"cycle {self.cycle}: read took {latency} cycles")
            chain.reading -= 1
            self.checked_reads += 1
            progress = True
        else:
            assert corrected == 0 and uncorrectable == 0 and log_valid == 0, (
                f"cycle {self.cycle}: decode outcome without a read response")

        self.sample_join()

        # Chain returns
        for source in range(RETURN_PORTS):
            chain = self.returns[source]
            if chain is not None and (ret_ready >> source) & 1:
                for cell in chain.cells:
                    assert cell in self.owned, f"bench returned cell {cell} it does not hold"
                    self.owned.remove(cell)
                    self.memory.pop(cell, None)
                    self.links.pop(cell, None)
                    self.link_bytes.pop(cell, None)
                    self.flips.pop(cell, None)
                self.returned_cells += len(chain.cells)
                self.returns[source] = None
                self.last_return = (self.cycle, source, chain.cells)
                progress = True

        # Model of the high-water mark after this cycle, which follows the
        # occupancy two cycles late
        if self.clear:
            self.high_water = self.held_last
        else:
            self.high_water = max(self.high_water, self.held_last)
        self.held_last = held_before

        if progress or not self.busy():
            self.last_progress = self.cycle
        assert self.cycle - self.last_progress < STALL_LIMIT, (
            f"cycle {self.cycle}: no transfer for {STALL_LIMIT} cycles")

    def sample_join(self):
        """Join handshake, and the link RAM write of the join taken one cycle earlier."""
        dut = self.dut
        ready = int(dut.join_ready_o.value)
        if self.join_landed is not None:
            cell, following, count = self.join_landed
            ram = dut.u_link_ram
            assert int(ram.en_i.value) == 1 and int(ram.we_i.value) == 1, (
                f"cycle {self.cycle}: join of cell {cell} taken without a link RAM write")
            assert int(ram.addr_i.value) == cell, (
                f"cycle {self.cycle}: link RAM wrote cell {int(ram.addr_i.value)}, join was {cell}")
            expect = (following << LINK_BYTES_W) | count
            assert int(ram.wdata_i.value) == expect, (
                f"cycle {self.cycle}: link RAM wrote {int(ram.wdata_i.value):05x} for cell {cell}, "
                f"expected {expect:05x}")
            self.join_landed = None
        if self.join is None:
            assert ready == 0, f"cycle {self.cycle}: join ready without a join"
            return
        self.max_join_wait = max(self.max_join_wait, self.cycle - self.join_offered)
        if ready:
            cell, following, count = self.join
            assert cell in self.owned and following in self.owned, (
                f"bench joined cell {cell} to {following} without holding both")
            self.links[cell] = following
            self.link_bytes[cell] = count
            self.join_landed = self.join
            self.join = None
            self.joins_done += 1
            self.last_progress = self.cycle

    def check_decode(self, cell, data, flips, rsp, corrected, uncorrectable, log_valid):
        """Corrected data, poison, counts and log of one response against the flips made."""
        mask = (1 << ecc.DATA_BITS) - 1
        poison = known_field(rsp, CELL_DATA_W, CELL_WORDS, f"poison of cell {cell}")
        expect_poison = 0
        expect_corrected = 0
        first_bad = None
        for word in range(CELL_WORDS):
            outcome, syndrome = word_outcome(flips.get(word, set()))
            if outcome == "uncorrectable":
                expect_poison |= 1 << word
                if first_bad is None:
                    first_bad = (word, syndrome)
                continue
            expect_corrected += outcome == "corrected"
            got = known_field(rsp, ecc.DATA_BITS * word, ecc.DATA_BITS,
                              f"data of cell {cell} word {word}")
            assert got == (data >> (ecc.DATA_BITS * word)) & mask, (
                f"cycle {self.cycle}: data of cell {cell} word {word} differs ({outcome})")
        expect_uncorrectable = bin(expect_poison).count("1")
        assert poison == expect_poison, (
            f"cycle {self.cycle}: cell {cell} poison {poison:04b}, expected {expect_poison:04b}")
        assert corrected == expect_corrected, (
            f"cycle {self.cycle}: cell {cell} corrected count {corrected}, "
            f"expected {expect_corrected}")
        assert uncorrectable == expect_uncorrectable, (
            f"cycle {self.cycle}: cell {cell} uncorrectable count {uncorrectable}, "
            f"expected {expect_uncorrectable}")
        assert log_valid == int(first_bad is not None), (
            f"cycle {self.cycle}: cell {cell} log valid {log_valid}")
        if first_bad is not None:
            log = known_field(self.dut.ecc_log_o.value, 0, ECC_LOG_W, "error log")
            word, syndrome = first_bad
            expect_log = (((cell & 1) << 23) | ((cell >> 1) << 11) | (word << ecc.CHECK_BITS)
                          | syndrome)
            assert log == expect_log, (
                f"cycle {self.cycle}: cell {cell} log {log:06x}, expected {expect_log:06x}")
            self.logged.append((cell, word, syndrome))
        if not flips:
            self.clean_reads += 1
        self.corrected_words += corrected
        self.uncorrectable_words += uncorrectable

    def flip(self, cell, word, bits):
        """Invert code word bits of a stored word in the bank macros, as a fault would."""
        assert cell in self.memory, f"cell {cell} holds no written data"
        done = self.flips.setdefault(cell, {}).setdefault(word, set())
        done.symmetric_difference_update(bits)
        assert len(done) <= 2, "more than two flips in a word are beyond the code"
        # Writes through the handle land later in the time step, so each macro
        # column is read and written once with all of its flips
        masks = {}
        for bit in bits:
            column = bit // MACRO_WIDTH
            masks[column] = masks.get(column, 0) ^ (1 << (bit % MACRO_WIDTH))
        row = cell >> 1
        bank = self.dut.g_group[cell & 1].u_group.g_bank[word].u_bank
        for column, mask in masks.items():
            macro = bank.g_row[row // MACRO_DEPTH].g_column[column].g_2048x39.u_macro
            entry = macro.mem[row % MACRO_DEPTH]
            entry.value = entry.value.to_unsigned() ^ mask

    # Choice of the next cycle's drives

    def plan(self):
        rng = self.rng
        if self.schedule is not None:
            self.schedule(self)
        forced = self.alloc_at.pop(self.cycle + 1, set())
        for port in range(NUM_PORTS):
            room = self.pool_limit is None or len(self.pool[port]) < self.pool_limit
            self.alloc_ready[port] = (port not in self.idle_ports
                                      and len(self.owned) < self.held_limit and room
                                      and rng.random() < self.alloc_chance)
            if port in forced:
                self.alloc_ready[port] = True

        for port in range(NUM_PORTS):
            self.plan_message(port)
            paced = self.cycle - self.last_write[port] >= self.write_gap
            due = not self.message_due[port] or self.message_due[port][0] <= self.cycle + 1
            if (self.write[port] is None and self.message[port] and paced and due
                    and rng.random() < self.write_chance):
                self.write[port] = self.message[port].popleft()
                if self.message_due[port]:
                    self.message_due[port].popleft()

        # Dropped chains leave the parser's queue in order on its own source
        for port in range(NUM_PORTS):
            if self.drop_queue[port] and self.returns[port] is None:
                chain, _ = self.drop_queue[port][0]
                self.give_back(port, chain.cells)

        if self.join is None and self.join_queue:
            self.join = self.join_queue.popleft()
            self.join_offered = self.cycle + 1

        self.plan_read()
        self.plan_returns()
        self.clear = rng.random() < self.clear_chance

    def plan_message(self, port, length=None):
        rng = self.rng
        if self.message[port] or self.write[port] is not None or not self.pool[port]:
            return None
        if not self.auto_messages and length is None:
            return None
        if length is None:
            if self.next_length[port] is None:
                self.next_length[port] = rng.randint(1, self.longest_message)
            length = self.next_length[port]
        if len(self.pool[port]) < length:
            return None
        self.next_length[port] = None
        cells = self.pool[port][:length]
        del self.pool[port][:length]
        return self.start_message(port, cells)

    def start_message(self, port, cells, at_once=False, due=None, drop=False):
        """Queue the writes of a chain of held cells on a port, head first."""
        rng = self.rng
        for index, cell in enumerate(cells):
            data = rng.getrandbits(CELL_DATA_W)
            if index + 1 < len(cells):
                self.message[port].append((cell, True, cells[index + 1], data))
            elif rng.random() < self.garbage_tail_chance:
                self.message[port].append((cell, True, rng.randrange(CELL_COUNT), data))
            else:
                self.message[port].append((cell, False, 0, data))
        chain = Chain(cells)
        chain.at_once = at_once
        if due is None:
            self.message_chain[port] = chain
        else:
            # Frames of a line-rate schedule may overlap in the parser's queue
            self.message_due[port].extend(due)
            self.frame_chains[port].append([chain, len(cells)])
            if drop:
                chain.drop_due = due[-1]
        return chain

    def finish_chain(self, port, chain):
        """File a written message, or return it at once while its links may be queued."""
        if chain.drop_due is not None:
            chain.returning = True
            self.drop_queue[port].append((chain, chain.drop_due))
            return
        chain.filed = self.cycle
        if self.playout and self.rng.random() < self.window_drop_chance:
            self.window_drops.append(chain)
            chain.returning = True
            return
        free_sources = [s for s in self.return_sources if self.returns[s] is None]
        at_once = chain.at_once or self.rng.random() < self.return_at_once_chance
        if free_sources and at_once:
            self.give_back(self.rng.choice(free_sources), chain.cells)
        else:
            self.chains.append(chain)
            if self.read_at_once and not self.read_queue:
                self.read_cells(chain, list(chain.cells))

    def idle_chains(self):
        return [c for c in self.chains if c.reading == 0 and not c.returning]

    def plan_read(self):
        rng = self.rng
        if self.read_request is not None:
            return
        if self.playout and not self.read_queue and self.cycle >= self.read_hold_until:
            for chain in self.chains:
                if not chain.read_done and not chain.returning:
                    if self.cycle - chain.filed >= self.playout_delay:
                        chain.read_done = True
                        self.read_cells(chain, list(chain.cells))
                    break
        elif not self.read_queue and rng.random() < self.read_chance:
            candidates = [c for c in self.chains if not c.returning]
            if candidates:
                roll = rng.random()
                newest = self.chains[-1]
                if roll < 0.3 and newest in candidates:
                    # Tail first, while the chain's link writes may still be queued
                    chain = newest
                    order = list(reversed(chain.cells))
                elif roll < 0.8:
                    chain = rng.choice(candidates)
                    order = list(chain.cells)
                else:
                    chain = rng.choice(candidates)
                    order = [rng.choice(chain.cells) for _ in range(rng.randint(1, 8))]
                self.read_cells(chain, order)
        paced = self.cycle - self.last_read >= self.read_gap
        if self.read_queue and paced and rng.random() < self.read_request_chance:
            self.read_request = self.read_queue.popleft()

    def measure_parser_queues(self, ret_ready):
        """Entries the parser's write and drop queues would hold this cycle."""
        for port in range(NUM_PORTS):
            level = int(self.dut.g_link_queue[port].u_queue.u_fifo.level_q.value)
            self.max_link_queue[port] = max(self.max_link_queue[port], level)
            queued = int(self.write[port] is not None)
            queued += sum(1 for due in self.message_due[port] if due <= self.cycle)
            self.max_write_queue[port] = max(self.max_write_queue[port], queued)
            drops = len(self.drop_queue[port])
            for chain, _ in self.frame_chains[port]:
                if chain.drop_due is not None and chain.drop_due <= self.cycle:
                    drops += 1
            self.max_drop_queue[port] = max(self.max_drop_queue[port], drops)
            if self.drop_queue[port] and (ret_ready >> port) & 1 and self.returns[port] is not None:
                _, pushed = self.drop_queue[port].popleft()
                self.max_drop_wait = max(self.max_drop_wait, self.cycle - pushed)
            if self.alloc_ready[port]:
                self.alloc_wait[port] += 1
                self.max_alloc_wait = max(self.max_alloc_wait, self.alloc_wait[port])
            else:
                self.alloc_wait[port] = 0

    def plan_returns(self):
        rng = self.rng
        if self.playout:
            self.plan_playout_returns()
            return
        free_sources = [s for s in self.return_sources if self.returns[s] is None]
        if not free_sources:
            return
        if rng.random() < self.return_chance:
            candidates = self.idle_chains()
            if candidates:
                chain = rng.choice(candidates)
                self.chains.remove(chain)
                parts = [chain.cells]
                if len(chain.cells) > 1 and rng.random() < self.split_chance:
                    cut = rng.randint(1, len(chain.cells) - 1)
                    parts = [chain.cells[:cut], chain.cells[cut:]]
                for cells in parts:
                    if free_sources:
                        source = free_sources.pop(rng.randrange(len(free_sources)))
                        self.give_back(source, cells)
                    else:
                        self.chains.append(Chain(cells))

        # An allocated cell that was never written goes back on its own
        for port in range(NUM_PORTS):
            if free_sources and self.pool[port] and rng.random() < self.single_return_chance:
                source = free_sources.pop(rng.randrange(len(free_sources)))
                self.give_back(source, [self.pool[port].pop()])

    def plan_playout_returns(self):
        """Unpack returns read chains on source 4, playout discards unread ones on 3."""
        if self.returns[2] is None and self.window_drops:
            self.give_back(2, self.window_drops.popleft().cells)
        if self.returns[4] is None:
            for chain in self.chains:
                if chain.read_done and chain.reading == 0 and not chain.returning:
                    self.chains.remove(chain)
                    self.give_back(4, chain.cells)
                    break
        if self.returns[3] is None and self.rng.random() < self.discard_chance:
            for chain in self.chains:
                if not chain.read_done and not chain.returning:
                    self.chains.remove(chain)
                    self.give_back(3, chain.cells)
                    break

    def read_cells(self, chain, cells):
        """Queue reads of cells of a chain, which is kept until every response is checked."""
        chain.reading += len(cells)
        self.read_queue.extend((cell, chain) for cell in cells)

    def give_back(self, source, cells):
        """Return cells the bench holds, as one chain on the given source."""
        assert self.returns[source] is None
        part = Chain(cells)
        part.returning = True
        self.returns[source] = part

    def take_chain(self, length, group=None):
        """Remove and return an idle written chain of at least the given length."""
        for chain in self.idle_chains():
            in_group = group is None or all(cell & 1 == group for cell in chain.cells)
            if len(chain.cells) >= length and in_group:
                self.chains.remove(chain)
                return chain.cells
        return None

    def take_cells(self, count, group=None):
        """Remove and return exactly the given number of cells from an idle written chain."""
        cells = self.take_chain(count, group)
        assert cells is not None, "no written chain left to reuse"
        if len(cells) > count:
            self.chains.append(Chain(cells[count:]))
        return cells[:count]

    async def wait_for(self, condition, limit=20000):
        for _ in range(limit):
            if condition():
                return
            await self.step()
        assert False, "condition not reached"

    async def drain(self, limit=20000):
        """Stop new work and run until nothing is outstanding."""
        saved = (self.alloc_chance, self.read_chance)
        self.alloc_chance = 0.0
        self.read_chance = 0.0
        for _ in range(limit):
            if not self.busy():
                break
            await self.step()
        assert not self.busy(), "bench did not drain"
        self.alloc_chance, self.read_chance = saved
