"""Unit tests of the resampler against scipy's upfirdn."""
import os
import random
from collections import deque
from math import gcd

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from src_model import (COEF_SETS, COPRIME_PAIRS, CFG_W, FIFO_WORDS, LANES, LATENCY, NUM_STREAMS,
                       OBUF_DEPTH, RATIO_MAX, SWITCH_W, TAPS_MAX, WORD_W, extra_delay, pack_cfg,
                       pack_coefs, pack_switch_cfg, pack_tap_counts, pack_word, resample,
                       switch_outputs, unpack_block)

COEF_MIN = -(1 << 17)
COEF_MAX = (1 << 17) - 1
SAMPLE_MIN = -(1 << 15)
SAMPLE_MAX = (1 << 15) - 1

# Passes over the pair list. The first runs every pair with all 48 taps, and
# the next two cover every tap count from 1 to 48.
PAIR_PASSES = int(os.environ.get("SRC_PAIR_PASSES", "3"))


class Stream:
    def __init__(self, index):
        self.index = index
        self.running = False
        self.interp = 1
        self.decim = 1
        self.coef_set = 0
        self.phase = 0
        self.fifo = deque()
        self.words = []
        self.next_word = 0
        self.x_i = []
        self.x_q = []
        self.tags = []
        self.blocks = []
        self.grants = []
        self.skips = []
        self.skip_grants = []
        self.waited_skip_grants = []
        self.waited = False
        self.held = 0
        self.fifo_peak = 0
        self.expect = None
        self.push_chance = 1.0
        self.release_chance = 1.0
        self.push_period = 0
        self.push_phase = 0
        self.skip = False
        self.short = False
        self.held_short_grants = []
        self.clear = False
        self.release_force = None
        self.push_limit = None
        # Configuration on the ports, and a switch that an unarmed stream must ignore
        self.cfg_now = (1, 1, 0, 0)
        self.switch_cfg = (7, 5, (index + 3) % COEF_SETS, 0)
        self.switch_at = None
        self.armed = False
        self.take_delay = 0
        self.take_at = None
        self.notices = {}

    def load(self, interp, decim, coef_set, x_i, x_q, tags, switch=None, phase=0):
        """Input and configuration of a run, with an optional switch (sample, L, M, set[, phase])."""
        assert len(x_i) % LANES == 0
        self.interp = interp
        self.decim = decim
        self.coef_set = coef_set
        self.phase = phase
        self.cfg_now = (interp, decim, coef_set, phase)
        self.x_i = list(x_i)
        self.x_q = list(x_q)
        self.tags = list(tags)
        flags = [False] * len(self.x_i)
        self.switch_at = None
        self.armed = False
        self.take_at = None
        self.notices = {}
        if switch is not None:
            self.switch_at = switch[0]
            self.switch_cfg = tuple(switch[1:])
            self.armed = True
            flags[self.switch_at] = True
        self.words = [pack_word(self.x_i[n:n + LANES], self.x_q[n:n + LANES], self.tags[n:n + LANES],
                                flags[n:n + LANES])
                      for n in range(0, len(self.x_i), LANES)]
        self.next_word = 0
        self.fifo.clear()
        self.blocks = []
        self.grants = []
        self.skips = []
        self.skip_grants = []
        self.waited_skip_grants = []
        self.held_short_grants = []
        self.waited = False
        self.held = 0
        self.fifo_peak = 0

    @property
    def block_count(self):
        if self.switch_at is None:
            return len(self.x_i) // self.decim
        return self.switch_at // self.decim + (len(self.x_i) - self.switch_at) // self.switch_cfg[1]


def switch_values(stream):
    """L, M, set and phase of a stream's switch, phase 0 where none is given."""
    return (tuple(stream.switch_cfg) + (0,))[:4]


class Bench:
    def __init__(self, dut, salt):
        # The run's fixed seed picks the stimulus, so every run line is repeatable
        self.dut = dut
        self.rng = random.Random(cocotb.RANDOM_SEED * 100 + salt)
        self.streams = [Stream(s) for s in range(NUM_STREAMS)]
        self.cycle = 0
        self.coefs = [[0] * TAPS_MAX for _ in range(COEF_SETS)]
        self.tap_counts = [0] * COEF_SETS
        self.errors = []
        self.last_words = None
        self.pending = {}
        self.grant_cycles = deque(maxlen=8)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        dut.rst_ni.value = 0
        dut.fifo_valid_i.value = 0
        dut.fifo_word_i.value = 0
        dut.stream_cfg_i.value = 0
        dut.stream_run_i.value = 0
        dut.stream_clear_i.value = 0
        dut.switch_cfg_i.value = 0
        dut.switch_armed_i.value = 0
        dut.coef_i.value = 0
        dut.tap_count_i.value = 0
        dut.obuf_release_i.value = 0
        dut.skip_req_i.value = 0
        dut.skip_short_i.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    def write_coefs(self):
        self.pending["coef_i"] = pack_coefs(self.coefs)
        self.pending["tap_count_i"] = pack_tap_counts(self.tap_counts)

    def random_set(self, coef_set, taps, extreme=False):
        if extreme:
            values = [self.rng.choice([COEF_MIN, COEF_MAX]) for _ in range(TAPS_MAX)]
        else:
            values = [self.rng.randint(COEF_MIN, COEF_MAX) for _ in range(TAPS_MAX)]
        self.coefs[coef_set] = values
        self.tap_counts[coef_set] = taps

    def write_config(self):
        cfg = 0
        switch_cfg = 0
        armed = 0
        for s, stream in enumerate(self.streams):
            cfg |= pack_cfg(*stream.cfg_now) << (s * CFG_W)
            switch_cfg |= pack_switch_cfg(*stream.switch_cfg) << (s * SWITCH_W)
            armed |= int(stream.armed) << s
        self.pending["stream_cfg_i"] = cfg
        self.pending["switch_cfg_i"] = switch_cfg
        self.pending["switch_armed_i"] = armed

    def take_switches(self):
        """Take a switch as the aligner does: new values and armed low in the same cycle."""
        taken = False
        for stream in self.streams:
            if stream.take_at is not None and stream.take_at <= self.cycle and stream.armed:
                stream.cfg_now = stream.switch_cfg
                stream.armed = False
                taken = True
        if taken:
            self.write_config()

    def release_count(self, stream):
        if stream.release_force is not None:
            count = min(stream.held, stream.release_force)
            stream.release_force = None
            return count
        if stream.held == 0 or self.rng.random() >= stream.release_chance:
            return 0
        return min(stream.held, self.rng.randint(1, 3))

    def push(self, stream):
        if not stream.running or stream.next_word >= len(stream.words):
            return
        if stream.push_limit is not None and stream.next_word >= stream.push_limit:
            return
        if stream.push_period:
            if self.cycle % stream.push_period != stream.push_phase:
                return
            if len(stream.fifo) >= FIFO_WORDS:
                self.errors.append(f"stream {stream.index}: FIFO full at cycle {self.cycle}")
                return
        elif self.rng.random() >= stream.push_chance or len(stream.fifo) >= FIFO_WORDS:
            return
        stream.fifo.append(stream.words[stream.next_word])
        stream.next_word += 1
        stream.fifo_peak = max(stream.fifo_peak, len(stream.fifo))

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.take_switches()
        for name, value in self.pending.items():
            getattr(dut, name).value = value
        self.pending = {}
        valid = 0
        words = 0
        release = 0
        run = 0
        clear = 0
        skip = 0
        short = 0
        for s, stream in enumerate(self.streams):
            self.push(stream)
            if stream.fifo:
                valid |= 1 << s
                words |= stream.fifo[0] << (s * WORD_W)
            count = self.release_count(stream)
            stream.held -= count
            release |= count << (4 * s)
            run |= int(stream.running) << s
            clear |= int(stream.clear) << s
            skip |= int(stream.skip) << s
            short |= int(stream.skip and stream.short) << s
        dut.fifo_valid_i.value = valid
        if words != self.last_words:
            dut.fifo_word_i.value = words
            self.last_words = words
        dut.obuf_release_i.value = release
        dut.stream_run_i.value = run
        dut.stream_clear_i.value = clear
        dut.skip_req_i.value = skip
        dut.skip_short_i.value = short

        await ReadOnly()
        ready = int(dut.fifo_ready_o.value)
        for s, stream in enumerate(self.streams):
            if (valid >> s) & 1 and (ready >> s) & 1:
                stream.fifo.popleft()
        # A short skip needs a grant on each of the eight cycles before
        full = len(self.grant_cycles) == 8 and self.grant_cycles[0] == self.cycle - 8
        skips = int(dut.skip_done_o.value)
        for s, stream in enumerate(self.streams):
            if (skips >> s) & 1:
                stream.skips.append(self.cycle)
                if not stream.waited or (stream.short and not full):
                    self.errors.append(f"stream {s}: skip at cycle {self.cycle}, waited"
                                       f" {stream.waited}, short {stream.short}, full {full}")
        grant = 0
        if int(dut.u_sched.grant_valid_o.value):
            grant = 1 << int(dut.u_sched.grant_stream_o.value)
            granted = self.streams[int(dut.u_sched.grant_stream_o.value)]
            granted.grants.append(self.cycle)
            self.grant_cycles.append(self.cycle)
            if granted.skip:
                granted.skip_grants.append(self.cycle)
                if granted.waited and granted.short and not full:
                    granted.held_short_grants.append(self.cycle)
                elif granted.waited:
                    granted.waited_skip_grants.append(self.cycle)
        notice = int(dut.grant_notice_o.value)
        if notice != grant | skips:
            self.errors.append(f"grant notice {notice:#x} at cycle {self.cycle}, grants {grant:#x}"
                               f" and skips {skips:#x}")
        switched = int(dut.grant_switched_o.value)
        if switched & ~notice:
            self.errors.append(f"grant switched {switched:#x} without a notice at cycle {self.cycle}")
        for s, stream in enumerate(self.streams):
            if (notice >> s) & 1:
                bit = (switched >> s) & 1
                stream.notices[self.cycle] = (bit, stream.armed)
                if bit and stream.armed and stream.take_at is None:
                    stream.take_at = self.cycle + 1 + stream.take_delay
        # A skip request takes a ready block only once it has waited since the stream's last grant
        request = int(dut.u_sched.request_i.value)
        for s, stream in enumerate(self.streams):
            waiting = (request >> s) & 1 and not (grant >> s) & 1
            stream.waited = (stream.waited or waiting) and not (grant >> s) & 1 and not stream.clear
        if int(dut.block_valid_o.value):
            stream_index, count, start, block_switched, i_sum, q_sum = unpack_block(int(dut.block_o.value))
            stream = self.streams[stream_index]
            stream.blocks.append((self.cycle, count, start, i_sum, q_sum, block_switched))
            stream.held += count
            if stream.held > OBUF_DEPTH:
                self.errors.append(f"stream {stream_index}: {stream.held} outputs held, credit exceeded")
        self.cycle += 1

    async def run_until(self, done, limit):
        start = self.cycle
        while not done():
            if self.cycle - start > limit:
                raise AssertionError(f"watchdog: no completion after {limit} cycles")
            await self.step()
        assert not self.errors, self.errors[:5]

    def finished(self, streams):
        return all(len(st.blocks) + len(st.skips) >= st.block_count and st.held == 0 for st in streams)

    async def run_batch(self, streams, limit):
        """Loads the sets and configuration, starts the streams and runs until all of them are done."""
        self.write_coefs()
        self.write_config()
        await self.step()
        for stream in streams:
            stream.running = True
        await self.run_until(lambda: self.finished(streams), limit)

    def plan(self, stream):
        """First input, L and expected sums of every block, across the switch if there is one."""
        if stream.switch_at is None:
            old_blocks = len(stream.x_i) // stream.decim
        else:
            first = stream.switch_at
            assert first % stream.decim == 0, "switch flag off the old block grid"
            old_blocks = first // stream.decim
        old_taps = self.coefs[stream.coef_set][:self.tap_counts[stream.coef_set]]
        old_i = resample(stream.x_i, old_taps, stream.interp, stream.decim, old_blocks * stream.interp,
                         stream.phase)
        old_q = resample(stream.x_q, old_taps, stream.interp, stream.decim, old_blocks * stream.interp,
                         stream.phase)
        blocks = []
        for b in range(old_blocks):
            outputs = slice(b * stream.interp, (b + 1) * stream.interp)
            blocks.append((b * stream.decim, stream.interp, old_i[outputs], old_q[outputs], False))
        if stream.switch_at is not None:
            interp, decim, coef_set, phase = switch_values(stream)
            new_blocks = (len(stream.x_i) - first) // decim
            new_taps = self.coefs[coef_set][:self.tap_counts[coef_set]]
            new_i = switch_outputs(stream.x_i, new_taps, interp, decim, first, new_blocks * interp, phase)
            new_q = switch_outputs(stream.x_q, new_taps, interp, decim, first, new_blocks * interp, phase)
            for b in range(new_blocks):
                outputs = slice(b * interp, (b + 1) * interp)
                blocks.append((first + b * decim, interp, new_i[outputs], new_q[outputs], True))
        return blocks

    def check(self, stream):
        """Put grants and skips in block order and compare every block with the model."""
        plan = self.plan(stream)
        events = sorted([(c, "grant") for c in stream.grants] + [(c, "skip") for c in stream.skips])
        assert len(events) == len(plan), \
            f"stream {stream.index}: {len(events)} blocks for {len(plan)} expected"
        assert len(stream.blocks) == len(stream.grants), f"stream {stream.index}: blocks lost"
        outputs = iter(stream.blocks)
        compared = 0
        for block_index, (cycle, kind) in enumerate(events):
            first_input, interp, expect_i, expect_q, new = plan[block_index]
            name = f"stream {stream.index} block {block_index} L{interp} ({kind} at cycle {cycle})"
            # The flagged block and the blocks before the switch is taken report the switch
            noticed, armed = stream.notices[cycle]
            expect_switched = int(new and (first_input == stream.switch_at or armed))
            assert noticed == expect_switched, f"{name}: grant switched {noticed}, expected {expect_switched}"
            if kind == "skip":
                assert not stream.tags[first_input], f"{name}: tagged block skipped"
                continue
            arrival, count, start, i_sum, q_sum, block_switched = next(outputs)
            if cycle in stream.waited_skip_grants:
                assert stream.tags[first_input], f"{name}: untagged block granted during skip"
            assert arrival - cycle == LATENCY, f"{name}: took {arrival - cycle} cycles"
            assert count == interp, f"{name}: count {count}"
            assert start == int(stream.tags[first_input]), f"{name}: start_of_frame {start}"
            assert block_switched == expect_switched, f"{name}: switched {block_switched}"
            expect_i = expect_i + [0] * (RATIO_MAX - interp)
            expect_q = expect_q + [0] * (RATIO_MAX - interp)
            assert i_sum == expect_i, f"{name} I: {i_sum} != {expect_i}"
            assert q_sum == expect_q, f"{name} Q: {q_sum} != {expect_q}"
            compared += 1
        return compared

    def random_input(self, samples, tag_every=0):
        x_i = [self.rng.randint(SAMPLE_MIN, SAMPLE_MAX) for _ in range(samples)]
        x_q = [self.rng.randint(SAMPLE_MIN, SAMPLE_MAX) for _ in range(samples)]
        tags = [bool(tag_every) and n % tag_every == 0 for n in range(samples)]
        return x_i, x_q, tags

    async def clear(self, streams):
        for stream in streams:
            stream.running = False
            stream.clear = True
        await self.step()
        # The output buffer is emptied with the clear, as the aligner does
        for stream in streams:
            stream.clear = False
            stream.fifo.clear()
            stream.held = 0
        await self.step()


def blocks_for(decim, blocks):
    """Sample count that fills whole words and whole blocks."""
    unit = LANES * decim // gcd(LANES, decim)
    return ((blocks * decim + unit - 1) // unit) * unit


@cocotb.test()
async def test_pairs(dut):
    """Every coprime (L, M) pair, tap counts 1 to 48, random gaps and backpressure."""
    bench = Bench(dut, 11)
    await bench.start()
    rng = bench.rng
    used_counts = set()
    pairs = [pair for _ in range(PAIR_PASSES) for pair in COPRIME_PAIRS]
    full_runs = len(COPRIME_PAIRS)
    tap_counts = []
    batch_index = 0
    compared = 0
    while pairs:
        batch, pairs = pairs[:NUM_STREAMS], pairs[NUM_STREAMS:]
        active = []
        for s, (interp, decim) in enumerate(batch):
            if not tap_counts:
                tap_counts = list(range(1, TAPS_MAX + 1))
                rng.shuffle(tap_counts)
            if full_runs:
                full_runs -= 1
                taps = TAPS_MAX
            else:
                taps = tap_counts.pop()
            used_counts.add(taps)
            bench.random_set(s, taps)
            stream = bench.streams[s]
            samples = blocks_for(decim, rng.randint(12, 24) + (TAPS_MAX // interp) // decim)
            frame = decim * rng.randint(3, 9)
            stream.load(interp, decim, s, *bench.random_input(samples, frame))
            stream.push_chance = rng.choice([1.0, 0.5, 0.2])
            stream.release_chance = rng.choice([1.0, 0.6, 0.1])
            active.append(stream)
        await bench.run_batch(active, 20000)
        for stream in active:
            compared += bench.check(stream)
        await bench.clear(active)
        batch_index += 1
    dut._log.info("%d blocks compared over %d batches", compared, batch_index)
    if len(COPRIME_PAIRS) * (PAIR_PASSES - 1) >= TAPS_MAX:
        assert used_counts == set(range(1, TAPS_MAX + 1)), "tap counts not all covered"



@cocotb.test()
async def test_paper_example(dut):
    """L = 3, M = 5 with 15 taps, one coefficient per path, checked by impulse.

    This is the example of "Polyphase Realisation of Fractional Sample Rate
    Converters", Section 3.
    """
    bench = Bench(dut, 12)
    await bench.start()
    interp, decim, taps = 3, 5, 15
    # Branch table of that example: p_l, the mapped index (l M) mod L, and the
    # extra delay of 9 high-rate periods, which is three input samples.
    branch_p = [0, 1, 3]
    mapped = [0, 2, 1]
    assert extra_delay(interp, decim) == 9
    assert [(l * decim) % interp for l in range(interp)] == mapped
    assert [(l * decim) // interp for l in range(interp)] == branch_p
    delay_inputs = branch_p[interp - 1]
    amplitude = 12345
    weight = -77777
    for first in (0, NUM_STREAMS):
        active = []
        for s in range(NUM_STREAMS):
            tap = first + s
            if tap >= taps:
                continue
            values = [bench.rng.randint(COEF_MIN, COEF_MAX) for _ in range(TAPS_MAX)]
            values[:taps] = [0] * taps
            values[tap] = weight
            bench.coefs[s] = values
            bench.tap_counts[s] = taps
            # Impulse on an input that tap reaches: n0 + p - p_l + floor(k / L) = j M
            branch = mapped.index(tap % interp)
            impulse = next(n for n in range(decim, 3 * decim)
                           if (n + delay_inputs - branch_p[branch] + tap // interp) % decim == 0)
            block = (impulse + delay_inputs - branch_p[branch] + tap // interp) // decim
            samples = blocks_for(decim, block + 4)
            x_i = [0] * samples
            x_q = [0] * samples
            x_i[impulse] = amplitude
            x_q[impulse] = -amplitude
            stream = bench.streams[s]
            stream.load(interp, decim, s, x_i, x_q, [False] * samples)
            stream.expect = (block, branch)
            active.append(stream)
        await bench.run_batch(active, 5000)
        for stream in active:
            bench.check(stream)
            hits = [(b, l, blk[3][l], blk[4][l]) for b, blk in enumerate(stream.blocks)
                    for l in range(RATIO_MAX) if blk[3][l] or blk[4][l]]
            block, branch = stream.expect
            assert hits == [(block, branch, amplitude * weight, -amplitude * weight)], \
                f"tap {stream.coef_set + first}: impulse response {hits}, expected block {block} output {branch}"
        await bench.clear(active)


@cocotb.test()
async def test_full_scale(dut):
    """Full-scale alternating input and extreme coefficients never wrap the sums."""
    bench = Bench(dut, 13)
    await bench.start()
    ratios = [(1, 1), (1, 8), (2, 1), (3, 2), (8, 7), (7, 8), (5, 3), (4, 1)]
    for c in range(COEF_SETS):
        bench.coefs[c] = [COEF_MIN if t % 2 == 0 else COEF_MAX for t in range(TAPS_MAX)]
        bench.tap_counts[c] = TAPS_MAX
    bench.coefs[1] = [COEF_MIN] * TAPS_MAX
    bench.write_coefs()
    active = []
    for s, (interp, decim) in enumerate(ratios):
        samples = blocks_for(decim, 24 + TAPS_MAX // decim)
        x_i = [SAMPLE_MAX if n % 2 == 0 else SAMPLE_MIN for n in range(samples)]
        x_q = [SAMPLE_MIN] * samples if s == 0 else [SAMPLE_MIN if n % 2 == 0 else SAMPLE_MAX for n in range(samples)]
        stream = bench.streams[s]
        stream.load(interp, decim, {0: 1, 1: 0}.get(s, s), x_i, x_q, [False] * samples)
        active.append(stream)
    bench.write_config()
    await bench.step()
    for stream in active:
        stream.running = True
    await bench.run_until(lambda: bench.finished(active), 5000)
    for stream in active:
        bench.check(stream)
    # 48 products of 2**32 need 39 bits, so a narrower sum would have failed above
    peak = max(abs(v) for blk in bench.streams[0].blocks for v in blk[4][:1])
    assert peak == TAPS_MAX * (1 << 32), f"peak Q sum {peak}"
    peak_i = max(abs(v) for st in active for blk in st.blocks for v in blk[3])
    assert peak_i >= 1 << 37, f"alternating peak {peak_i}"


@cocotb.test()
async def test_full_load(dut):
    """Eight streams at 3/2 from 122.88 Msps keep the engine busy every cycle."""
    bench = Bench(dut, 14)
    await bench.start()
    interp, decim, cps = 3, 2, 4
    for c in range(COEF_SETS):
        bench.random_set(c, TAPS_MAX)
    bench.write_coefs()
    active = []
    blocks = 240
    for s, stream in enumerate(bench.streams):
        stream.load(interp, decim, s, *bench.random_input(blocks * decim, 32))
        # One word of four samples every 16 cycles, half of the streams in step
        stream.push_period = LANES * cps
        stream.push_phase = 0 if s < NUM_STREAMS // 2 else LANES * cps // 2
        stream.release_chance = 1.0
        active.append(stream)
    bench.write_config()
    await bench.step()
    for stream in active:
        stream.running = True
    await bench.run_until(lambda: bench.finished(active), 4000)
    grants = sorted(c for st in active for c in st.grants)
    # Steady state: the middle of the run sees a grant on every cycle
    window = grants[len(grants) // 4: 3 * len(grants) // 4]
    span = window[-1] - window[0] + 1
    assert len(window) >= span * 0.98, f"{len(window)} grants in {span} cycles"
    peak = max(st.fifo_peak for st in active)
    dut._log.info("%d grants in %d steady cycles, deepest FIFO %d words", len(window), span, peak)
    assert peak < FIFO_WORDS, f"FIFO reached {peak} words"
    for stream in active:
        bench.check(stream)


@cocotb.test()
async def test_skip_clear(dut):
    """Skip drops untagged blocks without an engine cycle; clear restarts a stream."""
    bench = Bench(dut, 15)
    await bench.start()
    rng = bench.rng
    for c in range(COEF_SETS):
        bench.random_set(c, rng.randint(1, TAPS_MAX))
    bench.write_coefs()
    ratios = [(3, 2), (1, 4), (5, 7), (8, 3)]
    active = []
    for s, (interp, decim) in enumerate(ratios):
        samples = blocks_for(decim, 60)
        stream = bench.streams[s]
        stream.load(interp, decim, s, *bench.random_input(samples, decim * 16))
        stream.push_chance = 0.7
        active.append(stream)
    bench.write_config()
    await bench.step()
    for stream in active:
        stream.running = True
    start = bench.cycle
    while not bench.finished(active):
        if bench.cycle - start > 8000:
            raise AssertionError("watchdog: skip run did not finish")
        phase = (bench.cycle - start) // 40
        for s, stream in enumerate(active):
            stream.skip = (phase + s) % 3 == 0
        await bench.step()
    assert not bench.errors, bench.errors[:5]
    for stream in active:
        stream.skip = False
        assert stream.skips, f"stream {stream.index} never skipped"
        bench.check(stream)
    assert any(st.skip_grants for st in active), "no tagged block met a skip request"

    # Clear with blocks in flight, then restart with a new ratio and fresh history
    stream = bench.streams[0]
    stream.load(2, 3, 0, *bench.random_input(blocks_for(3, 40), 0))
    bench.write_config()
    await bench.step()
    stream.running = True
    while len(stream.grants) < 5 or stream.grants[-1] != bench.cycle - 2:
        if bench.cycle > start + 20000:
            raise AssertionError("watchdog: no grant before clear")
        await bench.step()
    in_flight = len(stream.grants) - len(stream.blocks)
    assert in_flight > 0, "no block in flight at the clear"
    cleared_at = bench.cycle
    await bench.clear([stream])
    for _ in range(2 * LATENCY):
        await bench.step()
    late = [b for b in stream.blocks if b[0] > cleared_at]
    assert not late, f"{len(late)} blocks left after clear"
    stream.load(7, 4, 2, *bench.random_input(blocks_for(4, 30), 8))
    bench.write_config()
    await bench.step()
    stream.running = True
    await bench.run_until(lambda: bench.finished([stream]), 5000)
    bench.check(stream)


@cocotb.test()
async def test_short_skip(dut):
    """Short skips wait for a full engine: none at half load, some at full load."""
    bench = Bench(dut, 17)
    await bench.start()
    interp, decim, cps = 3, 2, 4
    for c in range(COEF_SETS):
        bench.random_set(c, TAPS_MAX)
    bench.write_coefs()

    # Four streams in step collide on every block and leave half of the engine idle
    half = bench.streams[:4]
    for s, stream in enumerate(half):
        stream.load(interp, decim, s, *bench.random_input(120 * decim))
        stream.push_period = LANES * cps
        stream.push_phase = 0
        stream.skip = True
        stream.short = True
    bench.write_config()
    await bench.step()
    for stream in half:
        stream.running = True
    await bench.run_until(lambda: bench.finished(half), 4000)
    for stream in half:
        assert not stream.skips, f"stream {stream.index}: short skip at half load"
        bench.check(stream)
    held = sum(len(st.held_short_grants) for st in half)
    assert held >= 20, f"only {held} waited blocks met a short skip request"
    dut._log.info("half load: %d waited blocks granted under a short skip request", held)
    for stream in half:
        stream.skip = False
        stream.short = False
    await bench.clear(half)

    # Eight streams fill the engine, and short requests come in phases
    for s, stream in enumerate(bench.streams):
        stream.load(interp, decim, s, *bench.random_input(240 * decim, 32))
        stream.push_period = LANES * cps
        stream.push_phase = 0 if s < NUM_STREAMS // 2 else LANES * cps // 2
        stream.short = True
    bench.write_config()
    await bench.step()
    for stream in bench.streams:
        stream.running = True
    start = bench.cycle
    while not bench.finished(bench.streams):
        if bench.cycle - start > 6000:
            raise AssertionError("watchdog: full-load skip run did not finish")
        phase = (bench.cycle - start) // 50
        for s, stream in enumerate(bench.streams):
            stream.skip = phase % 4 == 1 and s % 2 == 0
        await bench.step()
    assert not bench.errors, bench.errors[:5]
    for stream in bench.streams:
        stream.skip = False
        bench.check(stream)
    taken = sum(len(st.skips) for st in bench.streams)
    assert taken > 0, "no short skip taken on a full engine"
    dut._log.info("full load: %d short skips taken", taken)


@cocotb.test()
async def test_clear_on_output(dut):
    """A clear drops its stream's block wherever it is, the output cycle included."""
    bench = Bench(dut, 16)
    await bench.start()
    rng = bench.rng
    for c in range(COEF_SETS):
        bench.random_set(c, rng.randint(1, TAPS_MAX))
    bench.write_coefs()
    # Neighbours keep running through every clear and must stay exact
    neighbours = []
    for s, (interp, decim) in enumerate([(3, 2), (5, 7), (8, 3)], start=1):
        stream = bench.streams[s]
        stream.load(interp, decim, s, *bench.random_input(blocks_for(decim, 400), decim * 8))
        stream.push_chance = 0.5
        neighbours.append(stream)
    target = bench.streams[0]
    ratios = [(2, 3), (7, 4), (1, 1), (4, 1), (3, 8), (8, 5)]
    bench.write_config()
    await bench.step()
    for stream in neighbours:
        stream.running = True
    dropped = 0
    for offset in range(1, LATENCY + 1):
        interp, decim = ratios[offset % len(ratios)]
        target.load(interp, decim, 0, *bench.random_input(blocks_for(decim, 60), 0))
        bench.write_config()
        await bench.step()
        target.running = True
        while len(target.grants) < 4:
            if bench.cycle > 30000:
                raise AssertionError("watchdog: no grant before clear")
            await bench.step()
        granted = target.grants[-1]
        while bench.cycle < granted + offset:
            await bench.step()
        cleared_at = bench.cycle
        # Every grant from here on was still inside the engine at the clear
        in_flight = [g for g in target.grants if g + LATENCY >= cleared_at]
        assert granted in in_flight
        await bench.clear([target])
        for _ in range(2 * LATENCY):
            await bench.step()
        late = [b[0] for b in target.blocks if b[0] >= cleared_at]
        assert not late, f"clear {offset} cycles after a grant: blocks left at cycles {late}"
        assert len(target.blocks) == len(target.grants) - len(in_flight), \
            f"clear {offset} cycles after a grant: a block granted before the clear was lost"
        dropped += len(in_flight)
        dut._log.info("clear %d cycles after a grant dropped %d blocks", offset, len(in_flight))
    assert not bench.errors, bench.errors[:5]
    target.load(5, 3, 0, *bench.random_input(blocks_for(3, 30), 6))
    bench.write_config()
    await bench.step()
    target.running = True
    await bench.run_until(lambda: bench.finished([target] + neighbours), 20000)
    bench.check(target)
    for stream in neighbours:
        bench.check(stream)
    assert dropped >= LATENCY


def switch_input(bench, old_decim, new_decim, switch_block, new_blocks, old_frame, new_frame):
    """Random input with a switch flag on the first input of block `switch_block`.

    Frame tags fall every old_frame inputs before the flag and every new_frame
    inputs from it on, so the flagged sample is also sample 0 of a frame.
    """
    first = switch_block * old_decim
    samples = first + new_blocks * new_decim
    samples += -samples % LANES
    x_i, x_q, _ = bench.random_input(samples)
    tags = [False] * samples
    for n in range(0, first, old_frame):
        tags[n] = True
    for n in range(first, samples, new_frame):
        tags[n] = True
    return x_i, x_q, tags, first


def assert_history_used(bench, stream):
    """With 48 taps the first new block reads old inputs, so a fresh history gives other sums."""
    interp, decim, coef_set, phase = switch_values(stream)
    taps = bench.coefs[coef_set][:bench.tap_counts[coef_set]]
    first = stream.switch_at
    kept = switch_outputs(stream.x_i, taps, interp, decim, first, interp, phase)
    fresh = resample(stream.x_i[first:], taps, interp, decim, interp, phase)
    assert kept != fresh, f"stream {stream.index}: switch block does not depend on the old inputs"


@cocotb.test()
async def test_switch_ratios(dut):
    """Coefficient-only, 3/2 to 3/1, 4/1 to 3/2 and 3/2 to 4/1 switches, bit-exact across the switch."""
    bench = Bench(dut, 21)
    await bench.start()
    rng = bench.rng
    switches = [((3, 2), (3, 2)), ((3, 2), (3, 1)), ((4, 1), (3, 2)), ((3, 2), (4, 1))]
    delays = [0, 1, 3, 40, 200]
    reported = {"before": 0, "after": 0}
    for round_index in range(4):
        for c in range(COEF_SETS):
            bench.random_set(c, TAPS_MAX if round_index == 0 else rng.randint(1, TAPS_MAX))
        bench.write_coefs()
        active = []
        for s, ((old_interp, old_decim), (new_interp, new_decim)) in enumerate(switches):
            stream = bench.streams[s]
            switch_block = rng.randint(4, 16)
            x_i, x_q, tags, first = switch_input(bench, old_decim, new_decim, switch_block,
                                                 rng.randint(20, 40), old_decim * rng.randint(3, 6),
                                                 new_decim * rng.randint(3, 6))
            stream.load(old_interp, old_decim, s, x_i, x_q, tags,
                        switch=(first, new_interp, new_decim, s + NUM_STREAMS // 2))
            stream.take_delay = delays[(s + round_index) % len(delays)]
            active.append(stream)
        # Neighbours: one with a switch value it must ignore, one armed whose flag never comes
        plain = bench.streams[4]
        plain.load(3, 2, 0, *bench.random_input(blocks_for(2, 40), 2 * 5))
        plain.switch_cfg = (4, 1, 5)
        waiting = bench.streams[5]
        waiting.load(4, 1, 1, *bench.random_input(blocks_for(1, 40), 4))
        waiting.switch_cfg = (3, 2, 6)
        waiting.armed = True
        active += [plain, waiting]
        for stream in active:
            stream.push_chance = rng.choice([1.0, 0.6])
            stream.release_chance = rng.choice([1.0, 0.5, 0.2])
        bench.write_config()
        await bench.step()
        for stream in active:
            stream.running = True
        await bench.run_until(lambda: bench.finished(active), 20000)
        await bench.run_until(lambda: not any(st.armed for st in active[:len(switches)]), 400)
        for stream in active:
            bench.check(stream)
        for stream in active[:len(switches)]:
            if round_index == 0:
                assert_history_used(bench, stream)
            assert not stream.armed, f"stream {stream.index}: switch never taken"
            bits = [bit for bit, _ in stream.notices.values()]
            assert sum(bits) >= 1, f"stream {stream.index}: no notice reported the switch"
            reported["before"] += sum(bits)
            reported["after"] += sum(1 for cycle, (bit, armed) in stream.notices.items()
                                     if cycle > stream.take_at and not bit)
        for stream in (plain, waiting):
            assert not any(bit for bit, _ in stream.notices.values()), \
                f"stream {stream.index}: switch reported without a flag"
            assert not any(blk[5] for blk in stream.blocks), f"stream {stream.index}: switched block"
        assert waiting.armed
        await bench.clear(active)
    dut._log.info("%d notices reported the switch before it was taken, %d came after it",
                  reported["before"], reported["after"])
    assert reported["after"] > 0


@cocotb.test()
async def test_switch_neighbour(dut):
    """One stream switches 3/2 to 4/1 while its neighbour, on the same input, runs on unchanged."""
    bench = Bench(dut, 22)
    await bench.start()
    rng = bench.rng
    for c in range(COEF_SETS):
        bench.random_set(c, TAPS_MAX)
    bench.write_coefs()
    x_i, x_q, tags, first = switch_input(bench, 2, 1, 30, 60, 10, 5)
    switching = bench.streams[0]
    switching.load(3, 2, 0, x_i, x_q, tags, switch=(first, 4, 1, 1))
    switching.take_delay = 30
    neighbour = bench.streams[1]
    neighbour.load(3, 2, 0, x_i, x_q, [n % 10 == 0 for n in range(len(x_i))])
    neighbour.switch_cfg = switching.switch_cfg
    for stream in (switching, neighbour):
        stream.release_chance = 0.7
    bench.write_config()
    await bench.step()
    switching.running = True
    neighbour.running = True
    await bench.run_until(lambda: bench.finished([switching, neighbour]), 5000)
    bench.check(switching)
    bench.check(neighbour)
    # Same input and set up to the switch, so the same sums up to the switch block
    old_blocks = first // 2
    assert [b[3:5] for b in switching.blocks[:old_blocks]] == [b[3:5] for b in neighbour.blocks[:old_blocks]]
    assert all(b[1] == 3 and not b[5] for b in neighbour.blocks), "neighbour block changed"
    assert len(neighbour.blocks) == len(x_i) // 2
    assert any(b[1] == 4 and b[5] for b in switching.blocks)
    # Both streams were ready together, so the engine was shared around the switch
    close = [g for g in switching.grants if any(abs(g - h) <= 2 for h in neighbour.grants)]
    assert len(close) > 10, f"streams seldom met at the engine ({len(close)} grants)"


@cocotb.test()
async def test_switch_skipped(dut):
    """The flagged block and the next one are skipped, and later blocks still use the new history."""
    bench = Bench(dut, 23)
    await bench.start()
    for c in range(COEF_SETS):
        bench.random_set(c, TAPS_MAX)
    bench.write_coefs()
    # A skip never takes a tagged block, so this flag goes without a frame tag. Eight
    # 4/1 blocks fill the output buffer, so the flagged ninth waits for room.
    stream = bench.streams[0]
    switch_block = OBUF_DEPTH // 4
    x_i, x_q, _ = bench.random_input(blocks_for(2, 40))
    tags = [n == 0 for n in range(len(x_i))]
    stream.load(4, 1, 0, x_i, x_q, tags, switch=(switch_block, 3, 2, 1))
    stream.take_delay = 100
    stream.release_chance = 0.0
    bench.write_config()
    await bench.step()
    stream.running = True
    start = bench.cycle
    while not (len(stream.grants) == switch_block and int(dut.u_sched.request_i.value) & 1):
        assert bench.cycle - start < 500, "flagged block never waited for room"
        await bench.step()
    stream.skip = True
    while len(stream.skips) < 2:
        assert bench.cycle - start < 1000, "flagged block not skipped"
        await bench.step()
    stream.skip = False
    stream.release_chance = 1.0
    await bench.run_until(lambda: bench.finished([stream]), 5000)
    assert not bench.errors, bench.errors[:5]
    skipped = [stream.notices[c] for c in stream.skips]
    assert skipped == [(1, True), (1, True)], f"skip notices {skipped}"
    assert sum(1 for c in stream.grants if c < stream.skips[0]) == switch_block
    bench.check(stream)


@cocotb.test()
async def test_switch_room(dut):
    """Room for the flagged block is checked with its own L on a nearly full buffer."""
    bench = Bench(dut, 24)
    await bench.start()
    for c in range(COEF_SETS):
        bench.random_set(c, TAPS_MAX)
    bench.write_coefs()
    # Stream 0 grows from L = 3 to 4 and stream 1 shrinks from 4 to 3. Either
    # flagged block finds 29 outputs outstanding, room for 3 but not for 4.
    # The flagged word is held back until then, so that the 4/1 block is ready
    # in the cycle after its first input enters.
    cases = [(bench.streams[0], (3, 2), (4, 1), 10, 1), (bench.streams[1], (4, 1), (3, 2), 8, 3)]
    for stream, (old_interp, old_decim), (new_interp, new_decim), switch_block, release in cases:
        x_i, x_q, tags, first = switch_input(bench, old_decim, new_decim, switch_block, 30,
                                             old_decim * 5, new_decim * 4)
        stream.load(old_interp, old_decim, stream.index, x_i, x_q, tags,
                    switch=(first, new_interp, new_decim, stream.index + 2))
        stream.take_delay = 60
        stream.release_chance = 0.0
        stream.push_limit = first // LANES
        stream.expect = (switch_block, release)
    active = [case[0] for case in cases]
    growing, shrinking = active
    bench.write_config()
    await bench.step()
    for stream in active:
        stream.running = True
    start = bench.cycle

    # Both streams stall on a full buffer, then come down to 29 outstanding
    while not all(len(st.blocks) == st.expect[0] and not st.fifo for st in active):
        assert bench.cycle - start < 500, "streams never filled their buffers"
        await bench.step()
    for _ in range(4):
        await bench.step()
    for stream in active:
        stream.release_force = stream.expect[1]
    await bench.step()
    for stream in active:
        stream.push_limit = None
    pushed = bench.cycle
    for _ in range(30):
        await bench.step()
    assert len(growing.grants) == growing.expect[0], "L = 4 block granted with room for 3 only"
    assert len(shrinking.grants) == shrinking.expect[0] + 1, "L = 3 block not granted"
    assert shrinking.grants[-1] - pushed < 8, f"L = 3 block granted {shrinking.grants[-1] - pushed} cycles late"

    # One more output leaves room for four
    growing.release_force = 1
    await bench.step()
    released = bench.cycle - 1
    await bench.step()
    await bench.step()
    assert growing.grants[-1] == released + 1, \
        f"L = 4 block granted at cycle {growing.grants[-1]}, room came at {released + 1}"
    for stream in active:
        stream.release_chance = 1.0
    await bench.run_until(lambda: bench.finished(active), 5000)
    for stream in active:
        bench.check(stream)


def impulse_run(interp, decim, phase, taps):
    """Input position of an impulse that reaches tap 0, and the samples that show all taps."""
    delay = extra_delay(interp, decim) + phase
    # n M - n0 L = D + phase has a solution with n0 < M, since L and M are coprime
    impulse = next(n0 for n0 in range(decim) if (delay + n0 * interp) % decim == 0)
    last_output = (delay + taps - 1 + (impulse + 1) * interp) // decim
    return impulse, blocks_for(decim, last_output // interp + 2)


@cocotb.test()
async def test_phase_impulse(dut):
    """Every coprime pair, every phase below M and tap counts 1, 15 and 48 - phase, by impulse."""
    bench = Bench(dut, 31)
    await bench.start()
    rng = bench.rng
    amplitude = 23456
    runs = [(interp, decim, phase, taps) for interp, decim in COPRIME_PAIRS for phase in range(decim)
            for taps in sorted({1, 15, TAPS_MAX - phase})]
    compared = 0
    batches = 0
    while runs:
        batch, runs = runs[:NUM_STREAMS], runs[NUM_STREAMS:]
        active = []
        for s, (interp, decim, phase, taps) in enumerate(batch):
            bench.random_set(s, taps)
            impulse, samples = impulse_run(interp, decim, phase, taps)
            # The I impulse reaches tap 0 and the Q impulse, one input later, other taps
            x_i = [0] * samples
            x_q = [0] * samples
            x_i[impulse] = amplitude
            x_q[impulse + 1] = -amplitude - rng.randint(1, 1000)
            stream = bench.streams[s]
            stream.load(interp, decim, s, x_i, x_q, [n == 0 for n in range(samples)], phase=phase)
            stream.push_chance = rng.choice([1.0, 0.5])
            stream.expect = ((extra_delay(interp, decim) + phase + impulse * interp) // decim,
                             amplitude * bench.coefs[s][0])
            active.append(stream)
        await bench.run_batch(active, 5000)
        for stream in active:
            compared += bench.check(stream)
            # Tap 0 lands phase high-rate samples later than at phase 0
            output, value = stream.expect
            block = stream.blocks[output // stream.interp]
            assert block[3][output % stream.interp] == value, \
                f"L{stream.interp} M{stream.decim} phase {stream.phase}: output {output} is" \
                f" {block[3][output % stream.interp]}, expected tap 0 ({value})"
        # Every run starts from a cleared history
        await bench.clear(active)
        batches += 1
    dut._log.info("%d blocks compared over %d batches", compared, batches)


@cocotb.test()
async def test_paper_example_phase(dut):
    """The 3/5 example with 15 distinct taps at every phase: tap, branch and one coefficient per output."""
    bench = Bench(dut, 32)
    await bench.start()
    interp, decim, taps = 3, 5, 15
    delay = extra_delay(interp, decim)
    amplitude = 7
    # Distinct taps, and no product of one equals that of another
    values = bench.rng.sample(range(1000, COEF_MAX), taps)
    runs = [(phase, offset) for phase in range(decim) for offset in range(decim)]
    hits = {phase: [] for phase in range(decim)}
    while runs:
        batch, runs = runs[:NUM_STREAMS], runs[NUM_STREAMS:]
        active = []
        for s, (phase, offset) in enumerate(batch):
            bench.coefs[s] = values + [bench.rng.randint(COEF_MIN, COEF_MAX)
                                       for _ in range(TAPS_MAX - taps)]
            bench.tap_counts[s] = taps
            # Five impulse positions, one per residue of the input modulo M
            impulse = decim + offset
            samples = blocks_for(decim, (delay + decim + taps + (impulse + 1) * interp) // (decim * interp) + 2)
            x_i = [0] * samples
            x_q = [0] * samples
            x_i[impulse] = amplitude
            x_q[impulse] = -amplitude
            stream = bench.streams[s]
            stream.load(interp, decim, s, x_i, x_q, [False] * samples, phase=phase)
            stream.expect = impulse
            active.append(stream)
        await bench.run_batch(active, 5000)
        for stream in active:
            bench.check(stream)
            phase = stream.phase
            impulse = stream.expect
            for b, blk in enumerate(stream.blocks):
                for l in range(interp):
                    n = b * interp + l
                    i_sum, q_sum = blk[3][l], blk[4][l]
                    assert q_sum == -i_sum, f"phase {phase} output {n}: I {i_sum}, Q {q_sum}"
                    # The tap that the output takes from an impulse at n0 is n M - n0 L - D - phase
                    tap = n * decim - impulse * interp - delay - phase
                    took = [k for k in range(taps) if i_sum == amplitude * values[k]]
                    if 0 <= tap < taps:
                        assert took == [tap], \
                            f"phase {phase} impulse {impulse} output {n}: took taps {took}, expected {tap}"
                        branch = (n * decim - delay - phase) % interp
                        assert took[0] % interp == branch, \
                            f"phase {phase} output {n}: tap {took[0]} is not on branch {branch}"
                        hits[phase].append((n, took[0]))
                    else:
                        assert i_sum == 0, f"phase {phase} impulse {impulse} output {n}: {i_sum}, expected 0"
        await bench.clear(active)
    # Over the five impulse positions every tap is taken exactly once
    for phase in range(decim):
        taken = sorted(tap for _, tap in hits[phase])
        assert taken == list(range(taps)), f"phase {phase}: taps taken {taken}"


@cocotb.test()
async def test_switch_phase(dut):
    """A switch of the phase alone, and of the phase with the set, keeps the history bit-exact."""
    bench = Bench(dut, 33)
    await bench.start()
    rng = bench.rng
    # (old L, M, phase), (new L, M, phase), and whether the set changes too
    switches = [((3, 2, 0), (3, 2, 1), False), ((3, 2, 1), (3, 2, 0), True),
                ((5, 3, 2), (5, 3, 0), False), ((3, 4, 0), (3, 4, 3), True),
                ((4, 1, 0), (3, 2, 1), True), ((3, 2, 1), (4, 1, 0), False)]
    delays = [0, 1, 3, 40, 200]
    for round_index in range(3):
        for c in range(COEF_SETS):
            top = TAPS_MAX - RATIO_MAX + 1
            bench.random_set(c, top if round_index == 0 else rng.randint(1, top))
        bench.write_coefs()
        active = []
        for s, ((old_interp, old_decim, old_phase), (new_interp, new_decim, new_phase), new_set) \
                in enumerate(switches):
            stream = bench.streams[s]
            switch_block = rng.randint(4, 16)
            x_i, x_q, tags, first = switch_input(bench, old_decim, new_decim, switch_block,
                                                 rng.randint(20, 40), old_decim * rng.randint(3, 6),
                                                 new_decim * rng.randint(3, 6))
            coef_set = (s + 1) % COEF_SETS if new_set else s
            stream.load(old_interp, old_decim, s, x_i, x_q, tags,
                        switch=(first, new_interp, new_decim, coef_set, new_phase), phase=old_phase)
            stream.take_delay = delays[(s + round_index) % len(delays)]
            stream.push_chance = rng.choice([1.0, 0.6])
            stream.release_chance = rng.choice([1.0, 0.5, 0.2])
            active.append(stream)
        bench.write_config()
        await bench.step()
        for stream in active:
            stream.running = True
        await bench.run_until(lambda: bench.finished(active), 20000)
        await bench.run_until(lambda: not any(st.armed for st in active), 400)
        for stream in active:
            bench.check(stream)
            if round_index == 0:
                assert_history_used(bench, stream)
            assert sum(bit for bit, _ in stream.notices.values()) >= 1, \
                f"stream {stream.index}: no notice reported the switch"
        # The phase alone must change the sums from the flagged block on
        stream = active[0]
        interp, decim, coef_set, phase = switch_values(stream)
        taps = bench.coefs[coef_set][:bench.tap_counts[coef_set]]
        moved = switch_outputs(stream.x_i, taps, interp, decim, stream.switch_at, 4 * interp, phase)
        kept = switch_outputs(stream.x_i, taps, interp, decim, stream.switch_at, 4 * interp, stream.phase)
        assert moved != kept, "phase switch leaves the sums as they were"
        await bench.clear(active)
