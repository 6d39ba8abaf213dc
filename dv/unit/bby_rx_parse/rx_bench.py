"""Testbench of the MAC-port parser: MAC driver, cell manager side and checkers."""
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, with_timeout

import ecc
from rx_model import ACCEPTED, NO_CELL, OUTCOME_NAMES, predict

CLOCK_PS = 1666
CELL_BYTES = 64
CELL_COUNT = 8192
TIME_MASK = (1 << 40) - 1

# Packed layouts, most significant field first
CELL_WORDS = 4
CODE_BITS = CELL_WORDS * ecc.CODE_BITS
CELL_WRITE = [("cell_id", 13), ("has_next", 1), ("next", 13), ("code", CODE_BITS)]
CHAIN = [("head", 13), ("tail", 13), ("length", 10)]
DESC = [("fragment", 1), ("last", 1), ("subseq", 5), ("bytes", 11), ("stream", 3), ("seq", 8),
        ("arrival", 40), ("frame", 16), ("index", 24), ("count", 13), ("packing", 2)] + CHAIN
STREAM_CFG = [("rate", 2), ("packing", 2), ("interp", 4), ("decim", 4), ("coef_set", 3), ("phase", 3),
              ("delay_drop", 6), ("early", 24), ("late", 24), ("ta", 24), ("arm", 16),
              ("gain", 18)]
STREAM_CFG_W = sum(width for _, width in STREAM_CFG)
EAXC_ENTRY_W = 20
INJECT = [("arm", 1), ("port", 1), ("cell", 5), ("word", 2), ("double", 1), ("bit_b", 8),
          ("bit_a", 8)]

# Extra cycles allowed from a frame's last beat to its outcome
OUTCOME_LATENCY_MAX = 8
# Cycles from the outcome of a bound frame to the outcome of its injection
INJECT_LATENCY_MAX = 1


def unpack(value, layout):
    fields = {}
    for name, width in reversed(layout):
        fields[name] = value & ((1 << width) - 1)
        value >>= width
    return fields


def pack(fields, layout):
    value = 0
    for name, width in layout:
        value = (value << width) | (fields.get(name, 0) & ((1 << width) - 1))
    return value


class Ready:
    """Random ready that is never low for more than max_low cycles in a row."""

    def __init__(self, rng, probability=1.0, max_low=3, period=None):
        self.rng = rng
        self.probability = probability
        self.max_low = max_low
        self.period = period
        self.low = 0
        self.cycle = 0

    def next(self):
        self.cycle += 1
        if self.period is not None:
            ready = self.cycle % self.period == 0
        else:
            ready = self.low >= self.max_low or self.rng.random() < self.probability
        self.low = 0 if ready else self.low + 1
        return ready


class Injection:
    """One bind of an armed injection and what became of it."""

    def __init__(self, spec, frame):
        self.spec = spec
        self.frame = frame
        self.end_cycle = None
        self.kind = None
        self.cell = None
        self.code = None
        self.verified = False

    @property
    def mask(self):
        return ecc.flip_mask(self.spec["bit_a"], self.spec["bit_b"] if self.spec["double"]
                                else None)

    def __repr__(self):
        return f"injection {self.spec} into frame {self.frame}"


class Bench:
    def __init__(self, dut, seed, table=None, packings=None, supply=None, write_ready=None,
                 desc_ready=None, drop_ready=None, gap=0.0, arm_while_open=False,
                 reassembly=False, cells=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.table = table if table is not None else default_table()
        self.packings = packings if packings is not None else [0, 1, 2, 0, 1, 2, 0, 1]
        # None: the free list never runs dry; an integer: that many cells, never refilled
        self.supply_limit = supply
        self.write_ready = write_ready or Ready(self.rng, 0.6)
        self.desc_ready = desc_ready or Ready(self.rng, 0.7)
        self.drop_ready = drop_ready or Ready(self.rng, 0.7)
        self.gap = gap
        # REASSEMBLY of the next frame sent; each frame's beats carry their own
        self.reassembly = reassembly
        self.time_base = self.rng.getrandbits(40)

        # cells: the part of the buffer this port's free list hands out
        pool = list(range(CELL_COUNT)) if cells is None else list(cells)
        self.rng.shuffle(pool)
        if supply is None:
            self.free = deque(pool)
        else:
            self.free = deque(pool[:supply])
        self.held = set()
        self.written = {}
        self.beats = deque()
        self.frames = []
        self.expected = []
        self.expected_desc = deque()
        self.outcomes = []
        self.last_beat_cycle = []
        self.arrivals = []
        self.descs = 0
        self.drops = 0
        self.cells_left = supply
        self.errors = []
        self.cycle = 0
        self.reset_until = 2
        self.first_beat_cycles = []
        # Cycles from each descriptor's last beat to its valid, by kind
        self.desc_valid_since = None
        self.desc_latency = {"message": [], "fragment": []}

        # Injection: specs waiting to be armed, the one driven, binds and their outcomes
        self.inject_specs = deque()
        self.arm_spec = None
        self.arm_taken = False
        # Keep arm high with the next spec while an injection is open, as a
        # slow register block might
        self.arm_while_open = arm_while_open
        self.pending_bind = None
        self.open = None
        self.injections = []
        self.bound = {}
        self.awaiting_write = deque()
        self.flipped = {}
        assert ecc.table_is_sound(), "column table breaks the code's stated properties"

    def error(self, message):
        if len(self.errors) < 20:
            self.dut._log.error(message)
        self.errors.append(message)

    # Configuration and reset
    def configure(self):
        table = 0
        for entry, (valid, eaxc, stream) in enumerate(self.table):
            table |= ((valid << 19) | (eaxc << 3) | stream) << (EAXC_ENTRY_W * entry)
        self.dut.eaxc_table_i.value = table
        config = 0
        for stream, packing in enumerate(self.packings):
            fields = {name: self.rng.getrandbits(width) for name, width in STREAM_CFG}
            fields["packing"] = packing
            config |= pack(fields, STREAM_CFG) << (STREAM_CFG_W * stream)
        self.dut.stream_cfg_i.value = config

    async def start(self, others=()):
        """Reset and start this bench, and the benches of other ports on the same clock."""
        dut = self.dut
        for bench in (self, *others):
            bench.idle_inputs()
        dut.rst_ni.value = 0
        Clock(dut.clk_i, CLOCK_PS, unit="ps").start()
        await ClockCycles(dut.clk_i, 4)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        for bench in (self, *others):
            cocotb.start_soon(bench.loop())

    def idle_inputs(self):
        dut = self.dut
        self.configure()
        dut.s_axis_tvalid_i.value = 0
        dut.s_axis_tdata_i.value = 0
        dut.s_axis_tkeep_i.value = 0
        dut.s_axis_tlast_i.value = 0
        dut.s_axis_tuser_i.value = 0
        dut.alloc_valid_i.value = 0
        dut.alloc_cell_i.value = 0
        dut.cell_wr_ready_i.value = 0
        dut.drop_ready_i.value = 0
        dut.desc_ready_i.value = 0
        dut.inject_i.value = 0
        dut.reassembly_i.value = int(self.reassembly)
        dut.time_now_i.value = self.time_base

    # Stimulus
    def send(self, frame, bad_fcs=False):
        prediction = predict(frame, bad_fcs, self.table, self.packings, self.reassembly)
        if prediction.store and self.cells_left is not None:
            needed = prediction.cells
            if prediction.outcome == ACCEPTED and needed > self.cells_left:
                prediction.outcome = NO_CELL
            self.cells_left -= min(needed, self.cells_left)
        self.frames.append(frame)
        self.expected.append(prediction)
        number = len(self.frames) - 1
        if prediction.outcome == ACCEPTED:
            self.expected_desc.append((number, prediction))
        for offset in range(0, len(frame), 8):
            chunk = frame[offset:offset + 8]
            last = offset + 8 >= len(frame)
            self.beats.append((int.from_bytes(chunk, "little"), (1 << len(chunk)) - 1, last,
                               bad_fcs and last, number if offset == 0 else None,
                               self.reassembly))
        return prediction

    def inject(self, cell, word, bit_a, bit_b=None):
        """Queue an injection, armed once the one before it has been taken."""
        spec = dict(cell=cell, word=word, double=int(bit_b is not None), bit_a=bit_a,
                    bit_b=bit_b if bit_b is not None else self.rng.getrandbits(8))
        self.inject_specs.append(spec)
        return spec

    async def reset_midway(self, cycles=3):
        """Reset in the middle of traffic and forget every frame without an outcome."""
        dut = self.dut
        dut.rst_ni.value = 0
        self.reset_until = self.cycle + cycles + 2
        done = len(self.outcomes)
        self.beats.clear()
        del self.frames[done:], self.expected[done:], self.arrivals[done:]
        del self.last_beat_cycle[done:], self.first_beat_cycles[done:]
        self.expected_desc.clear()
        self.inject_specs.clear()
        self.arm_spec = None
        self.pending_bind = None
        self.open = None
        self.awaiting_write.clear()
        self.flipped.clear()
        self.dut.inject_i.value = 0
        self.held.clear()
        self.written.clear()
        self.desc_valid_since = None
        await ClockCycles(dut.clk_i, cycles)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        return done

    # One cycle: sample outputs and settle this cycle's inputs at the falling edge
    async def loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            now = (self.time_base + self.cycle) & TIME_MASK
            dut.time_now_i.value = now

            tready = bool(dut.s_axis_tready_o.value)
            if self.cycle > self.reset_until and not tready:
                self.error(f"tready low out of reset at cycle {self.cycle}")

            self.on_inject_pulses()
            armed = self.drive_inject()

            # MAC side, one beat per cycle unless a gap is drawn
            if self.beats and tready and not (self.gap and self.rng.random() < self.gap):
                data, keep, last, user, first, reassembly = self.beats.popleft()
                dut.reassembly_i.value = int(reassembly)
                if first is not None:
                    self.first_beat_cycles.append(self.cycle)
                    if armed and self.open is None:
                        self.pending_bind = (first, self.arm_spec)
                dut.s_axis_tvalid_i.value = 1
                dut.s_axis_tdata_i.value = data
                dut.s_axis_tkeep_i.value = keep
                dut.s_axis_tlast_i.value = int(last)
                dut.s_axis_tuser_i.value = int(user)
                if last:
                    self.arrivals.append(now)
                    self.last_beat_cycle.append(self.cycle)
            else:
                dut.s_axis_tvalid_i.value = 0
                dut.s_axis_tdata_i.value = self.rng.getrandbits(64)
                dut.s_axis_tlast_i.value = self.rng.getrandbits(1)

            # Free cells
            if self.free:
                dut.alloc_valid_i.value = 1
                dut.alloc_cell_i.value = self.free[0]
                if bool(dut.alloc_ready_o.value):
                    cell = self.free.popleft()
                    self.held.add(cell)
                    self.written.pop(cell, None)
            else:
                dut.alloc_valid_i.value = 0
                dut.alloc_cell_i.value = self.rng.getrandbits(13)

            # Chains and descriptors see only writes of earlier cycles
            ready = self.desc_ready.next()
            dut.desc_ready_i.value = int(ready)
            if bool(dut.desc_valid_o.value) and self.desc_valid_since is None:
                self.desc_valid_since = self.cycle
            if ready and bool(dut.desc_valid_o.value):
                self.on_desc(unpack(dut.desc_o.value.to_unsigned(), DESC))
                self.desc_valid_since = None
            ready = self.drop_ready.next()
            dut.drop_ready_i.value = int(ready)
            if ready and bool(dut.drop_valid_o.value):
                self.on_drop(unpack(dut.drop_chain_o.value.to_unsigned(), CHAIN))
            ready = self.write_ready.next()
            dut.cell_wr_ready_i.value = int(ready)
            if ready and bool(dut.cell_wr_valid_o.value):
                self.on_write(self.read_write())

            if bool(dut.outcome_valid_o.value):
                self.on_outcome(dut.outcome_o.value.to_unsigned())

    # Injection
    def on_inject_pulses(self):
        dut = self.dut
        taken = bool(dut.inject_taken_o.value)
        done = bool(dut.inject_done_o.value)
        missed = bool(dut.inject_missed_o.value)
        if done and missed:
            self.error(f"injection done and missed together at cycle {self.cycle}")
        if done or missed:
            if self.open is None:
                self.error(f"injection {'done' if done else 'missed'} at cycle {self.cycle} "
                           "with none bound")
            else:
                self.open.kind = "done" if done else "missed"
                if done:
                    self.awaiting_write.append(self.open)
                    if not self.expected[self.open.frame].store:
                        self.error(f"{self.open}: done in a frame that stores nothing")
                self.open = None
        if (self.open is not None and self.open.end_cycle is not None
                and self.cycle - self.open.end_cycle > INJECT_LATENCY_MAX):
            self.error(f"{self.open}: no outcome {INJECT_LATENCY_MAX} cycles after the frame's")
            self.open = None
        expected, self.pending_bind = self.pending_bind, None
        if taken and self.open is not None:
            self.error(f"injection taken at cycle {self.cycle} while {self.open} is open")
        elif taken and expected is None:
            self.error(f"injection taken at cycle {self.cycle} without a first beat under arm")
        elif expected is not None and not taken:
            self.error(f"frame {expected[0]}: first beat under arm, injection not taken")
        elif taken:
            record = Injection(expected[1], expected[0])
            self.injections.append(record)
            self.bound[record.frame] = record
            self.open = record
            self.arm_taken = True

    def drive_inject(self):
        """Emulate the register block: arm held until the parser takes the injection."""
        if self.arm_spec is not None and self.arm_taken:
            self.arm_spec = None
        if (self.arm_spec is None and self.inject_specs
                and (self.open is None or self.arm_while_open)):
            self.arm_spec = self.inject_specs.popleft()
            self.arm_taken = False
        if self.arm_spec is None:
            # Unarmed fields change freely, which shows that a bind latched its own
            fields = {name: self.rng.getrandbits(width) for name, width in INJECT}
            fields["arm"] = 0
        else:
            fields = dict(self.arm_spec, arm=1, port=self.rng.getrandbits(1))
        self.dut.inject_i.value = pack(fields, INJECT)
        return self.arm_spec is not None

    def read_write(self):
        """Cell write as code words, each with the mask of its unknown bits."""
        text = str(self.dut.cell_wr_o.value)
        control = text[:-CODE_BITS]
        if any(bit not in "01" for bit in control):
            self.error(f"cell write with unknown control bits {control}")
        clean = "".join(bit if bit in "01" else "0" for bit in control)
        write = unpack(int(clean, 2) << CODE_BITS, CELL_WRITE)
        words = []
        for word in range(CELL_WORDS):
            end = len(text) - ecc.CODE_BITS * word
            bits = text[end - ecc.CODE_BITS:end]
            value = int("".join(bit if bit in "01" else "0" for bit in bits), 2)
            unknown = int("".join("0" if bit in "01" else "1" for bit in bits), 2)
            # The buffer reads back every word of a cell, so none may be unknown
            if unknown:
                self.error(f"cell {write['cell_id']} word {word}: unknown bits {unknown:#x}")
            words.append((value, unknown))
        write["words"] = words
        return write

    def syndrome(self, value, unknown):
        """Check bits that differ from the data's own, over the bits known on both sides."""
        data_mask = (1 << ecc.DATA_BITS) - 1
        known = ~ecc.unknown_checks(unknown & data_mask) & ((1 << ecc.CHECK_BITS) - 1)
        unknown_checks = (unknown >> ecc.DATA_BITS) & known
        if unknown_checks:
            self.error(f"unknown check bits {unknown_checks:#x} over known data")
        stored = value >> ecc.DATA_BITS
        return (stored ^ ecc.check_bits(value & data_mask)) & known

    def check_code(self, write):
        """Every word clean, but the one flip an injection that is done put there."""
        cell = write["cell_id"]
        words = [value for value, _ in write["words"]]
        dirty = [word for word, (value, unknown) in enumerate(write["words"])
                 if self.syndrome(value, unknown)]
        if dirty:
            record = self.awaiting_write.popleft() if self.awaiting_write else None
            if record is None:
                self.error(f"cell {cell}: check bits of words {dirty} do not match their data")
            elif dirty != [record.spec["word"]]:
                self.error(f"cell {cell}: words {dirty} dirty, {record} names word "
                           f"{record.spec['word']}")
            else:
                word = record.spec["word"]
                value, unknown = write["words"][word]
                record.cell = cell
                record.code = value
                if self.syndrome(value ^ record.mask, unknown):
                    self.error(f"cell {cell} word {word}: the flip is not at the bits of {record}")
                words[word] = value ^ record.mask
                self.flipped[cell] = record
        write["data"] = sum((value & ((1 << ecc.DATA_BITS) - 1)) << (ecc.DATA_BITS * word)
                            for word, value in enumerate(words))

    # Checkers
    def on_write(self, write):
        self.check_code(write)
        cell = write["cell_id"]
        if cell not in self.held:
            self.error(f"write to cell {cell}, which the parser does not hold")
        if write["has_next"] and write["next"] not in self.held:
            self.error(f"cell {cell} links to {write['next']}, which the parser does not hold")
        self.written[cell] = write

    def walk(self, chain, kind):
        cells = [chain["head"]]
        for _ in range(chain["length"] - 1):
            write = self.written.get(cells[-1])
            if write is None or not write["has_next"]:
                self.error(f"{kind} chain {chain}: cell {cells[-1]} has no link written")
                return None
            cells.append(write["next"])
        if cells[-1] != chain["tail"]:
            self.error(f"{kind} chain {chain}: walk ends at {cells[-1]}, not at the tail")
            return None
        if len(set(cells)) != len(cells):
            self.error(f"{kind} chain {chain} has a loop")
            return None
        for cell in cells:
            if cell not in self.held:
                self.error(f"{kind} chain {chain} holds cell {cell}, not held or given twice")
                return None
        return cells

    def release(self, cells):
        for cell in cells:
            self.held.discard(cell)
            if self.supply_limit is None:
                self.free.append(cell)

    def on_drop(self, chain):
        self.drops += 1
        if chain["length"] == 0:
            self.error("dropped chain of length 0")
            return
        cells = self.walk(chain, "dropped")
        if cells is not None:
            for index, cell in enumerate(cells):
                record = self.flipped.pop(cell, None)
                if record is not None:
                    if index != record.spec["cell"]:
                        self.error(f"{record}: flip in cell {index} of a dropped chain")
                    record.verified = True
            self.release(cells)

    def check_injection(self, number, prediction, cells):
        """The flips of an accepted frame, each code word computed here from the payload."""
        record = self.bound.get(number)
        for index, cell in enumerate(cells):
            other = self.flipped.get(cell)
            if other is not None and other is not record:
                self.error(f"frame {number}: cell {index} holds the flip of {other}")
        if record is None:
            return
        target = record.spec["cell"]
        if target >= len(cells):
            if record.kind != "missed":
                self.error(f"{record}: {record.kind}, but the frame has {len(cells)} cells")
            return
        if record.kind != "done" or record.cell != cells[target]:
            self.error(f"{record}: {record.kind} with the flip in cell {record.cell}, expected "
                       f"in cell {cells[target]}")
            return
        self.flipped.pop(record.cell)
        word = record.spec["word"]
        written = self.written[record.cell]
        data = bytearray(written["data"].to_bytes(CELL_BYTES, "little"))
        start = target * CELL_BYTES
        payload = prediction.payload[start:start + CELL_BYTES]
        data[:len(payload)] = payload
        expected = ecc.encode(ecc.word_data(data, word)) ^ record.mask
        _, unknown = written["words"][word]
        if (record.code ^ expected) & ~unknown:
            self.error(f"{record}: code word {record.code:#x}, expected {expected:#x}")
        record.verified = True

    def on_desc(self, desc):
        self.descs += 1
        if not self.expected_desc:
            self.error(f"unexpected descriptor {desc}")
            return
        number, prediction = self.expected_desc.popleft()
        if number >= len(self.arrivals):
            self.error(f"descriptor of frame {number} before its last beat")
            return
        kind = "fragment" if prediction.fragment else "message"
        self.desc_latency[kind].append(self.desc_valid_since - self.last_beat_cycle[number])
        expected = dict(fragment=int(prediction.fragment), last=int(prediction.last),
                        subseq=prediction.subseq, bytes=prediction.bytes,
                        stream=prediction.stream, seq=prediction.seq,
                        arrival=self.arrivals[number], length=prediction.cells)
        # Section header fields hold only for a message or fragment 0
        if prediction.subseq == 0:
            expected.update(frame=prediction.frame, index=prediction.index & 0xFFFFFF,
                            count=prediction.count, packing=prediction.packing)
        for name, value in expected.items():
            if desc[name] != value:
                self.error(f"frame {number}: descriptor {name} is {desc[name]:#x}, "
                           f"expected {value:#x}")
        cells = self.walk(desc, "descriptor")
        if cells is None:
            return
        # Whole cells against the model, with the bytes past the payload as zeros
        for index, (cell, image) in enumerate(zip(cells, ecc.cells_of(prediction.payload))):
            write = self.written.get(cell)
            if write is None:
                self.error(f"frame {number}: descriptor before the write of cell {cell}")
                return
            data = write["data"].to_bytes(CELL_BYTES, "little")
            if data != image:
                wrong = next(i for i in range(CELL_BYTES) if data[i] != image[i])
                self.error(f"frame {number}: cell {index} differs from the model at byte {wrong} "
                           f"({len(prediction.payload)} payload bytes)")
            record = self.flipped.get(cell)
            for word, code in enumerate(ecc.encode_cell(int.from_bytes(image, "little"))):
                if record is not None and record.spec["word"] == word:
                    code ^= record.mask
                if write["words"][word][0] != code:
                    self.error(f"frame {number}: cell {index} word {word} code "
                               f"{write['words'][word][0]:#x}, expected {code:#x}")
        self.check_injection(number, prediction, cells)
        self.release(cells)

    def on_outcome(self, code):
        number = len(self.outcomes)
        self.outcomes.append(code)
        if number >= len(self.expected):
            self.error(f"outcome {code} without a frame")
            return
        expected = self.expected[number].outcome
        record = self.bound.get(number)
        if record is not None:
            record.end_cycle = self.cycle
        if code != expected:
            self.error(f"frame {number}: outcome {OUTCOME_NAMES.get(code, code)}, expected "
                       f"{OUTCOME_NAMES[expected]} {self.expected[number].reasons}")
        if number >= len(self.last_beat_cycle):
            self.error(f"frame {number}: outcome before its last beat")
        elif self.cycle - self.last_beat_cycle[number] > OUTCOME_LATENCY_MAX:
            self.error(f"frame {number}: outcome {self.cycle - self.last_beat_cycle[number]} "
                       "cycles after its last beat")

    # Completion
    def idle(self):
        return (not self.beats and len(self.outcomes) >= len(self.expected)
                and not self.expected_desc and not self.held)

    async def finish(self, cycles_per_frame=400):
        limit = 2000 + cycles_per_frame * len(self.frames) + 2 * len(self.beats)
        waited = 0
        while not self.idle() and not self.errors:
            await RisingEdge(self.dut.clk_i)
            waited += 1
            if waited > limit:
                break
        await ClockCycles(self.dut.clk_i, 20)
        summary = (f"{len(self.frames)} frames, {len(self.outcomes)} outcomes, {self.descs} "
                   f"descriptors, {self.drops} drops, {len(self.held)} cells held, "
                   f"{len(self.expected_desc)} descriptors missing, {len(self.beats)} beats unsent")
        self.dut._log.info(summary)
        assert waited <= limit, f"watchdog: no completion after {limit} cycles ({summary})"
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"
        assert len(self.outcomes) == len(self.expected), summary
        assert not self.held, f"cells never returned: {sorted(self.held)[:8]}"
        assert self.open is None and not self.arm_spec and not self.inject_specs, (
            f"injection left armed or open: {self.open}, {self.arm_spec}")
        for record in self.injections:
            assert record.kind is not None, f"{record} has no outcome"
            assert record.kind == "missed" or record.verified, f"{record}: flip never checked"
        tally = {}
        for code in self.outcomes:
            tally[OUTCOME_NAMES[code]] = tally.get(OUTCOME_NAMES[code], 0) + 1
        return tally


class PortView:
    """One parser of a pair, seen under the port names of a single parser."""

    SHARED = ("clk_i", "rst_ni", "_log")

    def __init__(self, dut, prefix):
        self._dut = dut
        self._prefix = prefix

    def __getattr__(self, name):
        if name in self.SHARED:
            return getattr(self._dut, name)
        return getattr(self._dut, self._prefix + name)


def default_table():
    """Entries 2 and 9 share an ID and entry 0 matches it too but is not valid."""
    table = [(0, 0, 0)] * 16
    table[0] = (0, 0x0202, 7)
    table[1] = (1, 0x0101, 0)
    table[2] = (1, 0x0202, 1)
    table[3] = (1, 0x0303, 2)
    table[5] = (1, 0x0404, 3)
    table[7] = (1, 0x0505, 4)
    table[9] = (1, 0x0202, 6)
    table[11] = (1, 0x0606, 5)
    table[15] = (1, 0x0707, 6)
    return table


# Stream 0 is 16-bit, 1 is BFP9 and 2 is BFP12 under the default packings
PC_ID_OF_PACKING = {0: 0x0101, 1: 0x0202, 2: 0x0303}
UNKNOWN_PC_ID = 0x0909


async def run_bench(bench, timeout_us):
    return await with_timeout(bench.finish(), timeout_us, "us")
