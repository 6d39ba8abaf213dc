"""Aligner behind the real resampler, fed sample words as the FIFOs would deliver them."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import resampler as model
from align_harness import (CLOCK_PS, CPS, D_ALIGN, EVENT_ALIGN_ERROR, EVENT_LAST_GUARD,
                           EVENT_SATURATED, EVENT_SWITCH_TAKEN, NUM_STREAMS, OBUF_DEPTH, AlignBench,
                           ArmDropper, StreamSource)

FIRST_PULSE = 200
LANES = 4
SAMPLE_MASK = 0xFFFF
COEF_W = 18
TAPS_MAX = 48
TAP_COUNT_W = 7
OUT_LOW = model.OUT_MIN
OUT_HIGH = model.OUT_MAX


class FedStream(StreamSource):
    """A stream's input samples in FIFO words, with the model outputs for checking."""

    def __init__(self, rng, index, rate, interp, decim, delay_drop, ta, taps, period, frames,
                 gain=0x20000, arm=2, inputs=None):
        cps = CPS[rate]
        n_in = period // cps
        count_in = (frames + 2) * n_in
        if inputs is None:
            x_i = [rng.randint(-30000, 30000) for _ in range(count_in)]
            x_q = [rng.randint(-30000, 30000) for _ in range(count_in)]
        else:
            x_i, x_q = inputs(count_in)
        n_out = period * interp // (decim * cps)
        count_out = (frames + 1) * n_out + delay_drop
        y_i = [int(v) for v in model.upfirdn_int64(taps, x_i, interp, decim, count_out)]
        y_q = [int(v) for v in model.upfirdn_int64(taps, x_q, interp, decim, count_out)]
        super().__init__(index, rate, interp, decim, delay_drop, ta, gain, arm, y_i, y_q, period)
        self.coef_set = index
        self.taps = taps
        self.words = []
        for first in range(0, count_in, LANES):
            tags = 0
            lanes_i = 0
            lanes_q = 0
            for lane in range(LANES):
                n = first + lane
                if n % n_in == 0:
                    tags |= 1 << lane
                lanes_i |= (x_i[n] & SAMPLE_MASK) << (16 * lane)
                lanes_q |= (x_q[n] & SAMPLE_MASK) << (16 * lane)
            self.words.append((tags << (128 + LANES)) | (lanes_i << 64) | lanes_q)
        self.next_word = 0

    def cfg(self):
        return dict(super().cfg(), coef_set=self.coef_set)


class RadioBench(AlignBench):
    """The aligner bench with the resampler in place of the stand-in."""

    async def start(self):
        dut = self.dut
        Clock(dut.clk_i, CLOCK_PS, unit="ps").start()
        for name in ("pkt_in_reset_i", "frame_pulse_i", "period_i", "period_valid_i",
                     "stream_cfg_i", "run_i", "fifo_valid_i", "fifo_word_i", "switch_arm_i",
                     "switch_cfg_i", "switch_frame_i"):
            getattr(dut, name).value = 0
        coef = 0
        counts = 0
        extra_sets = getattr(self, "extra_sets", {})
        for c in reversed(range(NUM_STREAMS)):
            taps = self.streams[c].taps if c in self.streams else extra_sets.get(c, [])
            counts = (counts << TAP_COUNT_W) | len(taps)
            for t in reversed(range(TAPS_MAX)):
                coef = (coef << COEF_W) | ((taps[t] if t < len(taps) else 0) & ((1 << COEF_W) - 1))
        dut.coef_i.value = coef
        dut.tap_count_i.value = counts
        dut.rst_ni.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)
        dut.period_i.value = self.period
        dut.period_valid_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.period_valid_i.value = 0
        self.driven = {"pkt_in_reset_i": 0, "frame_pulse_i": 0, "stream_cfg_i": 0, "run_i": 0,
                       "fifo_valid_i": 0, "fifo_word_i": 0, "switch_arm_i": 0, "switch_cfg_i": 0,
                       "switch_frame_i": 0}
        self.skips = {s: 0 for s in range(NUM_STREAMS)}
        self.ready_before = 0
        self.gaps = getattr(self, "gaps", {})
        self.watched = getattr(self, "watched", ())
        self.landings = {s: [] for s in self.watched}
        self.held_short = {s: 0 for s in self.watched}
        self.cycle = self.read("cycle_o")

    def _watch(self):
        """Cycles in which a block or skip of a watched stream reaches its output buffer."""
        if not self.watched:
            return
        src = self.dut.u_src
        waiting = int(src.waited_q.value) & (int(src.request.value) | self.read("skip_done_o"))
        short = self.read("skip_req_o") & self.read("skip_short_o")
        for s in self.watched:
            port = self.dut.u_align.g_stream[s].u_stream
            if int(port.block_valid_i.value) or int(port.skip_i.value):
                self.landings[s].append(self.cycle)
            self.held_short[s] += (waiting & short) >> s & 1

    def _source(self):
        self._watch()
        # A word was taken at the edge that began this cycle if it was offered and ready
        # in the cycle before. Ready only depends on resampler and aligner registers.
        taken = self.driven["fifo_valid_i"] & self.ready_before
        self.ready_before = self.read("fifo_ready_o")
        skips = self.read("skip_done_o")
        word_all = self.driven["fifo_word_i"]
        width = 2 * LANES + 128
        for s, src in self.streams.items():
            self.skips[s] += skips >> s & 1
            if taken >> s & 1:
                src.next_word += 1
        valid = 0
        for s, src in self.streams.items():
            gap = self.gaps.get(s)
            if gap is not None and gap[0] <= self.cycle <= gap[1]:
                continue
            if src.next_word < len(src.words):
                valid |= 1 << s
                word_all &= ~(((1 << width) - 1) << (width * s))
                word_all |= src.words[src.next_word] << (width * s)
        self.drive("fifo_word_i", word_all)
        self.drive("fifo_valid_i", valid)


async def run_bench(dut, seed, period, plans, pulses, frames, gaps=None, watched=()):
    rng = random.Random(seed)
    bench = RadioBench(dut, seed, period)
    bench.gaps = gaps or {}
    bench.watched = watched
    for s, (rate, interp, decim, drop, ta, tap_count) in enumerate(plans):
        taps = [rng.randint(-12000, 12000) for _ in range(tap_count)]
        bench.add_stream(FedStream(rng, s, rate, interp, decim, drop, ta, taps, period, frames))
    bench.max_cycles = pulses[-1] + 2 * period
    await bench.start()
    bench.pulse_at = set(pulses)
    bench.write_cfg()
    await bench.run_until(FIRST_PULSE + 20)
    for s in bench.streams:
        bench.set_run(s, 1)
    await bench.run_until(pulses[-1] + period)
    assert not bench.violations, bench.violations[0]
    return bench


def span(bench, stream, frame):
    src = bench.streams[stream]
    start = bench.timing.pulses[frame] + src.ta + D_ALIGN
    return start, start + bench.period - 1


def ceil_div(a, b):
    return -(-a // b)


def exact_limit(src):
    """Largest cut C that the specification gives exactly zero last-guard zeros for."""
    return OBUF_DEPTH - 2 * src.interp - ceil_div(OBUF_DEPTH * src.interp, src.decim * src.cps)


def cut_outputs(bench, stream, frame):
    """Outputs of a frame that the next pulse cuts off before they are strobed."""
    src = bench.streams[stream]
    distance = bench.timing.pulses[frame + 1] - bench.timing.pulses[frame]
    strobed = sum(1 for k in range(src.n_out)
                  if model.output_offset(k, src.interp, src.decim, src.cps) < distance)
    return src.n_out - strobed


def early_window_end(bench, stream, frame, cut):
    """Last cycle after an early pulse that may carry a last-guard zero."""
    src = bench.streams[stream]
    return span(bench, stream, frame)[0] + 2 * (src.decim + 1) * ceil_div(cut, src.interp) + 160


def underrun_window_end(src, first, last):
    """Last cycle after an input gap from first to last that may carry a last-guard zero."""
    rate = src.decim * (src.cps - 1) - 1
    return last + ceil_div((last - first) * (src.decim + 1), rate) + 160


def strobes_between(bench, stream, first, last):
    return sum(1 for t in bench.strobes[stream] if first <= t[0] <= last)


@cocotb.test()
async def test_resampler_outputs(dut):
    """Model outputs of mixed ratios, rates, K and taps through the resampler and aligner."""
    period = 1536
    frames = 3
    plans = [(0, 3, 2, 0, 0, 48), (1, 1, 1, 5, 100, 17), (1, 8, 1, 0, 37, 48),
             (2, 2, 3, 9, 500, 30), (0, 5, 4, 2, 13, 7), (2, 7, 6, 0, 900, 48),
             (0, 4, 1, 63, 1, 1), (1, 5, 8, 1, 250, 40)]
    pulses = [FIRST_PULSE + n * period for n in range(frames + 2)]
    bench = await run_bench(dut, 31, period, plans, pulses, frames)
    for s in range(NUM_STREAMS):
        guards = bench.check_stream(s, [2, 3], span(bench, s, 2)[0], span(bench, s, 3)[1],
                                    exact_after=0, log=dut._log)
        assert guards == 0
        assert not bench.events[s][EVENT_ALIGN_ERROR]


@cocotb.test()
async def test_early_pulse_full_engine(dut):
    """Eight 3/2 streams at 122.88 Msps fill the engine, an 800-cycle early pulse recovers."""
    period = 1536
    plans = [(0, 3, 2, 0, 30, 48)] * NUM_STREAMS
    pulses = [FIRST_PULSE + n * period for n in range(4)]
    early = pulses[-1] + period - 800
    pulses += [early + n * period for n in range(3)]
    bench = await run_bench(dut, 32, period, plans, pulses, 6)
    for s in range(NUM_STREAMS):
        cut = cut_outputs(bench, s, 3)
        end = early_window_end(bench, s, 4, cut)
        guards = bench.check_stream(s, [2, 3, 4, 5], span(bench, s, 2)[0], span(bench, s, 5)[1],
                                    exact_after=end, log=dut._log)
        last = max(bench.events[s][EVENT_LAST_GUARD])
        dut._log.info(f"stream {s}: cut {cut}, last guard zero {last - span(bench, s, 4)[0]}"
                      f" cycles after the first strobe, bound {end - span(bench, s, 4)[0]}")
        assert guards > 0 and bench.skips[s] > 0, f"stream {s}: no recovery through skips"
        assert len(bench.events[s][EVENT_ALIGN_ERROR]) == 1
        assert len([c for c in bench.events[s][EVENT_LAST_GUARD] if c <= span(bench, s, 5)[1]]) \
            == guards
        dut._log.info(f"stream {s}: {guards} guard zeros, {bench.skips[s]} skips")


def alternating(q_sign):
    """Full-scale +32767, -32768, ... on I, and on Q the same (q_sign 1) or its opposite (-1)."""
    def inputs(count):
        x_i = [OUT_HIGH if n % 2 == 0 else OUT_LOW for n in range(count)]
        x_q = x_i if q_sign > 0 else [OUT_LOW if n % 2 == 0 else OUT_HIGH for n in range(count)]
        return x_i, x_q
    return inputs


def alternating_taps(magnitudes):
    return [m if t % 2 == 0 else -m for t, m in enumerate(magnitudes)]


def split_taps(even_total, odd_total, pairs=20):
    """Alternating taps whose even and odd positions sum to the given magnitudes."""
    magnitudes = []
    for total in (even_total, odd_total):
        share = [total // pairs] * pairs
        share[0] += total - sum(share)
        magnitudes.append(share)
    return alternating_taps([magnitudes[t % 2][t // 2] for t in range(2 * pairs)])


@cocotb.test()
async def test_full_scale_alternating_saturation(dut):
    """Full-scale alternating input through high-gain alternating taps saturates as modeled."""
    period = 1536
    frames = 3
    rng = random.Random(33)

    # Taps alternate in sign, so with odd L every branch adds the alternating input coherently.
    # The 3/2 branches get different magnitudes, so one of them stays below full scale.
    branch_magnitudes = ((8000, 9500), (4000, 5000), (6500, 7500))
    polyphase = alternating_taps([rng.randint(*branch_magnitudes[t % 3]) for t in range(48)])
    busy = alternating_taps([rng.randint(2000, 3000) for _ in range(48)])
    corner = [131071, -131072, 131071, -131072, 131071, -131072, 131071]

    # At gain 1.5 these sums give steady outputs that round to exactly 32,767 and -32,768
    # without saturating. One more count on an even tap saturates the positive samples only.
    edge = split_taps(55000, 32381)
    over = split_taps(55001, 32381)

    plans = [(0, 3, 2, 0, 30, polyphase, 0x30000, -1), (1, 1, 1, 3, 200, busy, 0x28000, 1),
             (0, 1, 1, 0, 400, edge, 0x30000, -1), (2, 1, 1, 1, 600, over, 0x30000, 1),
             (2, 3, 2, 2, 10, corner, 0x3FFFF, 1)]
    bench = RadioBench(dut, 33, period)
    for s, (rate, interp, decim, drop, ta, taps, gain, q_sign) in enumerate(plans):
        bench.add_stream(FedStream(rng, s, rate, interp, decim, drop, ta, taps, period, frames,
                                   gain=gain, inputs=alternating(q_sign)))
    pulses = [FIRST_PULSE + n * period for n in range(frames + 2)]
    bench.max_cycles = pulses[-1] + 2 * period
    await bench.start()
    bench.pulse_at = set(pulses)
    bench.write_cfg()
    await bench.run_until(FIRST_PULSE + 20)
    for s in bench.streams:
        bench.set_run(s, 1)
    await bench.run_until(pulses[-1] + period)
    assert not bench.violations, bench.violations[0]

    # Outputs, flags and events
    saturated_by_ratio = {}
    unsaturated_extremes = 0
    for s, plan in enumerate(plans):
        first, last = span(bench, s, 2)[0], span(bench, s, 3)[1]
        assert bench.check_stream(s, [2, 3], first, last, exact_after=0, log=dut._log) == 0
        want = {c: value for c, value in bench.expected(s, [2, 3]).items() if first <= c <= last}
        want_saturated = sorted(c for c, value in want.items() if value[2])
        seen_saturated = [c for c in bench.events[s][EVENT_SATURATED] if first <= c <= last]
        assert seen_saturated == want_saturated, \
            f"stream {s}: {len(seen_saturated)} saturation events, model {len(want_saturated)}"
        ratio = plan[1:3]
        saturated_by_ratio[ratio] = saturated_by_ratio.get(ratio, 0) + len(want_saturated)
        extremes = sum(1 for value in want.values() if {OUT_LOW, OUT_HIGH} & set(value[:2]))
        unsaturated_extremes += sum(1 for value in want.values()
                                    if not value[2] and {OUT_LOW, OUT_HIGH} & set(value[:2]))
        dut._log.info(f"stream {s}: {len(want)} outputs, {len(want_saturated)} saturated,"
                      f" {extremes} at full scale")
    assert all(count > 0 for count in saturated_by_ratio.values()), saturated_by_ratio
    assert unsaturated_extremes > 0


async def underrun(dut, seed, plans, stream, length):
    """Inputs of one stream withheld for a while in frame 3, every stream checked to frame 5."""
    period = 1536
    pulses = [FIRST_PULSE + n * period for n in range(7)]
    first = pulses[3] + 400
    last = first + length - 1
    bench = await run_bench(dut, seed, period, plans, pulses, 5, gaps={stream: (first, last)})
    for s in range(len(plans)):
        src = bench.streams[s]
        end = underrun_window_end(src, first, last) if s == stream else 0
        guards = bench.check_stream(s, [2, 3, 4, 5], span(bench, s, 2)[0], span(bench, s, 5)[1],
                                    exact_after=end, log=dut._log)
        zeros = bench.events[s][EVENT_LAST_GUARD]
        assert not bench.events[s][EVENT_ALIGN_ERROR]
        if s != stream:
            assert guards == 0, f"stream {s}: {guards} guard zeros without an underrun"
            continue
        assert guards > 0, f"stream {s}: the gap of {length} cycles sent no guard zero"
        assert min(zeros) >= first, f"stream {s}: guard zero at {min(zeros)} before the gap"
        assert guards <= strobes_between(bench, s, first, end)
        dut._log.info(f"stream {s}: gap of {length} cycles, {guards} guard zeros, the last"
                      f" {max(zeros) - last} cycles after the gap, bound {end - last},"
                      f" {bench.skips[s]} skips")
    return bench


FULL_3_2 = [(0, 3, 2, 4, 30 + 8 * s, 48) for s in range(NUM_STREAMS)]
FULL_4_1 = [(0, 4, 1, 3, 20 + 16 * s, 48) for s in range(4)]


@cocotb.test()
async def test_underrun_full_engine_3_2_short(dut):
    """Eight 3/2 streams fill the engine and stream 3 loses its inputs for 90 cycles."""
    bench = await underrun(dut, 41, FULL_3_2, 3, 90)
    assert bench.skips[3] > 0, "stream 3 recovered without a skip on a full engine"


@cocotb.test()
async def test_underrun_full_engine_3_2_long(dut):
    """Eight 3/2 streams fill the engine and stream 3 loses its inputs for 400 cycles."""
    bench = await underrun(dut, 42, FULL_3_2, 3, 400)
    assert bench.skips[3] > 0, "stream 3 recovered without a skip on a full engine"


@cocotb.test()
async def test_underrun_four_streams_4_1_short(dut):
    """Four 4/1 streams fill the engine at one output per cycle, stream 2 loses 90 cycles."""
    await underrun(dut, 43, FULL_4_1, 2, 90)


@cocotb.test()
async def test_underrun_four_streams_4_1_long(dut):
    """Four 4/1 streams fill the engine at one output per cycle, stream 2 loses 400 cycles."""
    await underrun(dut, 44, FULL_4_1, 2, 400)


async def early_pulses(dut, seed, plans, first_cut, second_cut):
    """Frames 3 and 5 cut short by the given cycles.

    Returns the frames cut by at least one output, those of them within B, and the alignment
    errors of every stream.
    """
    period = 1536
    pulses = [FIRST_PULSE + n * period for n in range(4)]
    pulses.append(pulses[-1] + period - first_cut)
    pulses.append(pulses[-1] + period)
    pulses.append(pulses[-1] + period - second_cut)
    pulses.append(pulses[-1] + period)
    bench = await run_bench(dut, seed, period, plans, pulses, 7)
    cut_seen = 0
    exact_seen = 0
    for s in range(len(plans)):
        src = bench.streams[s]
        limit = exact_limit(src)
        exact_after = 0
        for frame in (3, 5):
            cut = cut_outputs(bench, s, frame)
            cut_seen += cut >= 1
            if cut <= limit:
                exact_seen += cut >= 1
            else:
                exact_after = max(exact_after, early_window_end(bench, s, frame + 1, cut))
            dut._log.info(f"stream {s}: frame {frame} cut by {cut}, exact limit {limit}")
        guards = bench.check_stream(s, [2, 3, 4, 5, 6], span(bench, s, 2)[0], span(bench, s, 6)[1],
                                    exact_after=exact_after, log=dut._log)
        if exact_after == 0:
            assert guards == 0, f"stream {s}: {guards} guard zeros after early pulses within B"
    errors = [len(bench.events[s][EVENT_ALIGN_ERROR]) for s in range(len(plans))]
    return cut_seen, exact_seen, errors


@cocotb.test()
async def test_early_pulse_exact(dut):
    """With spare engine cycles, a pulse early by at most B outputs sends no last-guard zero."""
    # Frame 5 is cut by 39 cycles, which cuts stream 0 by exactly its B of 14
    plans = [(0, 3, 2, 0, 30, 48), (1, 1, 1, 5, 100, 17), (2, 2, 3, 9, 500, 30), (0, 5, 4, 2, 13, 7)]
    cut_seen, exact_seen, errors = await early_pulses(dut, 45, plans, 24, 39)
    assert cut_seen == 2 * len(plans), "a frame was not cut"
    assert errors == [2] * len(plans), f"alignment errors {errors}"
    assert exact_seen >= 6


@cocotb.test()
async def test_underrun_alone(dut):
    """A 3/2 stream alone on the engine loses 400 cycles of input and pays by dropping."""
    bench = await underrun(dut, 46, [(0, 3, 2, 4, 30, 48)], 0, 400)
    assert bench.skips[0] == 0, f"{bench.skips[0]} skips with the engine to itself"


@cocotb.test()
async def test_early_pulse_exact_eight_streams(dut):
    """Eight streams at 90 % engine load, pulses 24 and 12 cycles early, exact where C <= B."""
    plans = [(0, 2, 1, 3, 0, 48), (0, 1, 1, 0, 40, 24), (0, 5, 2, 7, 80, 48), (1, 3, 2, 2, 120, 36),
             (0, 7, 8, 1, 160, 48), (2, 4, 3, 4, 200, 40), (1, 3, 1, 5, 240, 48), (1, 1, 2, 0, 280, 12)]
    _, exact_seen, _ = await early_pulses(dut, 47, plans, 24, 12)
    assert exact_seen >= 10


def owed_strobes(bench, stream, frames, first, last):
    """Strobes in [first, last] whose output had not reached the buffer, one per owed sample.

    A block or skip that reaches the buffer in cycle t is seen by a strobe decided in t + 1,
    and that strobe shows at the output one cycle later.
    """
    src = bench.streams[stream]
    landings = bench.landings[stream]
    owed = []
    for cycle, (_, _, _, frame, k) in sorted(bench.expected(stream, frames).items()):
        if not first <= cycle <= last:
            continue
        block = ((frame - src.arm) * src.n_out + src.delay_drop + k) // src.interp
        if block >= len(landings) or landings[block] > cycle - 2:
            owed.append(cycle)
    return owed


@cocotb.test()
async def test_short_debt_spare_engine(dut):
    """Two 3/2 streams, stream 0 runs dry and owes fewer than L samples, no skip past its debt."""
    period = 1536
    # Stream 1's time advance puts its requests on stream 0's ready blocks after the gap
    plans = [(0, 3, 2, 4, 30, 48), (0, 3, 2, 1, 36, 48)]
    pulses = [FIRST_PULSE + n * period for n in range(6)]
    first = pulses[3] + 400
    last = first + 82 - 1
    bench = await run_bench(dut, 48, period, plans, pulses, 4, gaps={0: (first, last)},
                            watched=(0,))
    window = span(bench, 0, 2)[0], span(bench, 0, 4)[1]
    owed = owed_strobes(bench, 0, [2, 3, 4], *window)
    bench.check_stream(0, [2, 3, 4], *window, log=dut._log)
    zeros = [t[0] for t in bench.strobes[0] if window[0] <= t[0] <= window[1] and t[3]]
    dut._log.info(f"gap {first}..{last}: owed {owed}, zeros {zeros}, skips {bench.skips[0]}")
    assert 0 < len(owed) < plans[0][1], f"{len(owed)} samples owed, the case needs 1 to L - 1"
    assert bench.held_short[0] > 0, "no waited block of stream 0 met a short skip request"
    assert zeros == owed, f"{len(zeros)} guard zeros for {len(owed)} owed samples"
    assert bench.check_stream(1, [2, 3, 4], *span(bench, 1, 2), log=dut._log) == 0


# Hitless switching

def switch_outputs(x, segments, flags, counts):
    """Output sequence of a stream across switches, from the definition of y2.

    Segment k starts at the flagged input j (0 for the first) and gives
    y_k[m] = u[m + L j' / M], u = upfirdn(h', x', L, M), where x' is x after (-j) mod M zeros
    and j' is j plus those zeros. Each segment runs for counts[k] outputs.
    """
    z = []
    for (taps, interp, decim), first, count in zip(segments, flags, counts):
        pad = (-first) % decim
        shifted = [0] * pad + list(x)
        offset = interp * (first + pad) // decim
        u = model.upfirdn_int64(taps, shifted, interp, decim, offset + count)
        z += [int(v) for v in u[offset:offset + count]]
    return z


class SwitchedStream(StreamSource):
    """A stream fed through the resampler whose rate, ratio, taps and gain change at given frames.

    Each setting is (first frame, rate, L, M, coefficient set, taps, gain), the first one at the
    arm frame. Sample 0 of every frame is tagged and sample 0 of each later setting's first frame
    carries the switch flag.
    """

    def __init__(self, rng, index, settings, delay_drop, ta, period, frames):
        arm = settings[0][0]
        last = arm + frames + 2
        bounds = [s[0] for s in settings[1:]] + [last]
        frame_inputs = {}
        for (first, rate, _, _, _, _, _), end in zip(settings, bounds):
            for frame in range(first, end):
                frame_inputs[frame] = period // CPS[rate]
        starts = {}
        total = 0
        for frame in range(arm, last):
            starts[frame] = total
            total += frame_inputs[frame]
        x_i = [rng.randint(-30000, 30000) for _ in range(total)]
        x_q = [rng.randint(-30000, 30000) for _ in range(total)]
        flags = [starts[s[0]] for s in settings]
        counts = [(end_flag - flag) * s[2] // s[3]
                  for s, flag, end_flag in zip(settings, flags, flags[1:] + [total])]
        filters = [(s[5], s[2], s[3]) for s in settings]
        y_i = switch_outputs(x_i, filters, flags, counts)
        y_q = switch_outputs(x_q, filters, flags, counts)
        _, rate, interp, decim, first_set, taps, gain = settings[0]
        super().__init__(index, rate, interp, decim, delay_drop, ta, gain, arm, y_i, y_q, period)
        for first, rate, interp, decim, coef_set, _, gain in settings[1:]:
            self.add_switch(first, rate, interp, decim, gain, coef_set)
        self.coef_set = first_set
        self.taps = taps
        tags = {starts[frame] for frame in starts}
        flagged = set(flags[1:])
        self.words = []
        for first in range(0, total - total % LANES, LANES):
            tag_bits = flag_bits = lanes_i = lanes_q = 0
            for lane in range(LANES):
                n = first + lane
                tag_bits |= int(n in tags) << lane
                flag_bits |= int(n in flagged) << lane
                lanes_i |= (x_i[n] & SAMPLE_MASK) << (16 * lane)
                lanes_q |= (x_q[n] & SAMPLE_MASK) << (16 * lane)
            self.words.append((tag_bits << (128 + LANES)) | (flag_bits << 128) | (lanes_i << 64)
                              | lanes_q)
        self.next_word = 0

    def cfg(self):
        return dict(super().cfg(), coef_set=self.coef_set)


def spec_strobes(pulse, ta, interp, decim, cps, n_out, stop):
    """Strobe cycles of one frame from pulse(f) + TA + D_align + ceil(k M cps / L)."""
    cycles = []
    for k in range(n_out):
        cycle = pulse + ta + D_ALIGN + -(-k * decim * cps // interp)
        if cycle >= stop:
            break
        cycles.append(cycle)
    return cycles


@cocotb.test()
async def test_switch_4_1_to_3_2_and_back(dut):
    """4/1 from 30.72 Msps switches to 3/2 from 122.88 Msps and back, beside a stream that stays."""
    rng = random.Random(51)
    period = 1536
    frames = 8
    first_switch, second_switch = 5, 8
    taps = [[rng.randint(-12000, 12000) for _ in range(count)] for count in (48, 36, 40)]
    settings = [(2, 2, 4, 1, 0, taps[0], 0x20000),
                (first_switch, 0, 3, 2, 5, taps[1], 0x18000),
                (second_switch, 2, 4, 1, 0, taps[0], 0x20000)]
    bench = RadioBench(dut, 51, period)
    bench.add_stream(SwitchedStream(rng, 0, settings, 3, 500, period, frames))
    bench.add_stream(FedStream(rng, 1, 0, 3, 2, 2, 100, taps[2], period, frames))
    bench.extra_sets = {5: taps[1]}
    pulses = [FIRST_PULSE + n * period for n in range(frames + 3)]
    bench.max_cycles = pulses[-1] + 2 * period
    await bench.start()
    bench.watch_shadow = True
    ArmDropper(bench)
    bench.pulse_at = set(pulses)
    bench.write_cfg()
    await bench.run_until(FIRST_PULSE + 20)
    for s in bench.streams:
        bench.set_run(s, 1)

    arms = []
    for (frame, rate, interp, decim, coef_set, _, gain) in settings[1:]:
        await bench.run_until(pulses[frame - 2] + 100)
        bench.set_switch(0, frame, {"rate": rate, "interp": interp, "decim": decim,
                                    "coef_set": coef_set, "gain": gain})
        await bench.run_until(pulses[frame - 2] + 110)
        arms.append(bench.cycle)
        bench.set_arm(0, 1)
    await bench.run_until(pulses[frames + 1] + 1000)
    assert not bench.violations, bench.violations[0]

    # Every strobe on its cycle, frame by frame with that frame's configuration
    src = bench.streams[0]
    for frame in range(2, frames + 1):
        interp, decim, cps = src.frame_ratio(frame)
        stop = pulses[frame + 1] + src.ta + D_ALIGN
        want = spec_strobes(pulses[frame], src.ta, interp, decim, cps,
                            period * interp // (decim * cps), stop)
        seen = [t[0] for t in bench.strobes[0] if pulses[frame] + src.ta + D_ALIGN <= t[0] < stop]
        differ = [(a, b) for a, b in zip(seen, want) if a != b]
        assert seen == want, f"frame {frame}: {len(seen)} strobes, {len(want)} from the formula," \
                             f" first difference {differ[:1]}"

    # Values of both streams, and one switch taken per arm at the first strobe of its frame
    for s in (0, 1):
        guards = bench.check_stream(s, list(range(2, frames + 1)), span(bench, s, 2)[0],
                                    span(bench, s, frames)[1], exact_after=0, log=dut._log)
        assert guards == 0 and not bench.events[s][EVENT_ALIGN_ERROR]
    taken = bench.events[0][EVENT_SWITCH_TAKEN]
    starts = [pulses[frame] + src.ta + D_ALIGN for frame in (first_switch, second_switch)]
    assert len(taken) == 2 and all(start <= t <= start + 3 for t, start in zip(taken, starts)), \
        f"switches taken on {taken}, frames start on {starts}"
    assert [c for c in bench.shadow_changes[0] if c > arms[0]] == taken
    assert not bench.events[1][EVENT_SWITCH_TAKEN] and not bench.shadow_changes[1][1:]
    dut._log.info(f"switches taken {[t - start for t, start in zip(taken, starts)]} cycles after"
                  f" the first strobe of their frames")
