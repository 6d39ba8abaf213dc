import random
import sys

# Heavy imports with cocotb's assertion rewriting off, as in test_top.
_rewriters = [hook for hook in sys.meta_path if type(hook).__name__ == "AssertionRewritingHook"]
for _hook in _rewriters:
    sys.meta_path.remove(_hook)
import scapy.all  # noqa: E402, F401
import scipy.signal  # noqa: E402, F401
sys.meta_path[:0] = _rewriters

import cocotb  # noqa: E402
from cocotb.handle import Force, Release  # noqa: E402
from cocotb.triggers import FallingEdge, RisingEdge  # noqa: E402

import regs  # noqa: E402
from bby_model import (CNT_ALIGN_ERROR, CNT_LAST_GUARD, CNT_SATURATED, CNT_ZERO_FILLED,  # noqa: E402
                       guard_zeros, underrun_debt_most)
from ecpri import PACK_16, PACK_BFP9, PACK_BFP12  # noqa: E402
from playout import StreamConfig  # noqa: E402
from resampler import D_ALIGN, block_load, design_taps  # noqa: E402
from stimulus import (EARLY, LATE, StreamPlan, build_messages, check_strobes, counter_faults,  # noqa: E402
                      program_stream, read_stream_counters)
from test_scenarios import irq_faults, schedule  # noqa: E402
from test_top import bring_up, log_model, report  # noqa: E402

P = 13440
TIMEOUT_US = 3000
# 16 and 39 cycles early cut 6 and 14 outputs of a 3/2 frame at 122.88 Msps, inside B = 14
EARLY_EXACT = (16, 39)
# 24 cycles early cut 9 outputs at 3/2 and 24 at 4/1
EARLY_FULL = 24
UNDERRUNS = (90, 400)
# After a release, unpack's next cell read is answered within 18 packet cycles and the crossing takes up to
# three radio cycles. We allow 64 radio cycles for the first input to reach the FIFO's read side.
REFILL = 64
DRY_LIMIT = 5000
# lane switch flags of a sample FIFO word, bits 131:128, with the frame tags at 135:132
FLAG_LSB = 128
TAG_LSB = 132
STREAM_UNDER_TEST = 3
# short underrun sweep, in radio cycles that keep every attempt on the same phase of the 8-cycle block period
ATTEMPT_GAP = 1200
ATTEMPT_FIRST = 800
COARSE_STEP = 32


def stream_plans(ratio, streams, arm, in_phase=False):
    """With in_phase, every stream has the same delay drop and an advance that differs by a whole number of
    blocks, so their blocks become ready on the same cycles."""
    L, M = ratio
    packings = [PACK_16, PACK_BFP9, PACK_BFP12]
    plans = []
    for n, stream in enumerate(streams):
        ta = 100 + (256 if in_phase else 173) * n
        cfg = StreamConfig(rate=0, packing=packings[n % 3], L=L, M=M, coef_set=0 if n % 2 else 6,
                           K=0 if in_phase else n % 5, early=EARLY, late=LATE, ta=ta, arm=arm,
                           gain=0x20000 - 0x800 * n)
        plans.append(StreamPlan(stream, cfg, n % 2, 0x0700 + stream, n, 240, amplitude=9000))
    return plans


async def start_streams(dut, ratio, streams, seed, frames, early=(), in_phase=False):
    """Brings up the streams at ratio L/M from 122.88 Msps and queues `frames` frames of messages for each.
    `early` holds (frame after the arm frame, cycles early) per early pulse, and the period runs on from each."""
    env, first, faults = await bring_up(dut, P)
    rng = random.Random(seed)
    arm = await env.frame_now() + 2
    epochs = {f: first + f * P for f in range(arm + frames + 2)}
    if early:
        shifts = dict(early)
        for f in range(arm + 1, arm + frames + 2):
            epochs[f] = epochs[f - 1] + P - shifts.get(f - arm, 0)
        env.timing.schedule([epochs[f] for f in range(1, arm + frames + 2)], then_every=P)
    L, M = ratio
    await env.set_coefficients(0, design_taps(L, M, 48))
    await env.set_coefficients(6, design_taps(L, M, 33))
    plans = stream_plans(ratio, streams, arm, in_phase)
    for plan in plans:
        await program_stream(env, plan)
    await env.write(regs.IRQ_ENABLE, regs.IRQ_LAST_GUARD | regs.IRQ_ALIGN_ERROR)
    sends = []
    for plan in plans:
        sends += schedule(plan, build_messages(plan, range(arm, arm + frames), rng, P), epochs, rng, jitter=4000)
    cocotb.start_soon(env.send_at(sends))
    return env, faults, plans, arm, epochs


async def hold_writes(env, stream):
    """Shows unpack a full sample FIFO for the stream from now on. Returns the radio cycle."""
    # Forcing one element of bby_top's fifo_free is ignored by the simulator, so we force unpack's input
    # port, which carries the same net as unpack sees it.
    room = env.dut.u_unpack.fifo_free_i[stream]
    room.value = Force(0)
    cycle = env.radio_cycle()
    await RisingEdge(env.dut.clk_pkt_i)
    if room.value != 0:
        raise AssertionError(f"stream {stream}: forcing the free FIFO words to 0 had no effect")
    return cycle


def release_writes(env, stream):
    env.dut.u_unpack.fifo_free_i[stream].value = Release()
    return env.radio_cycle()


async def flag_write(env, stream, limit):
    """Radio cycle of unpack's next write of a word with a switch flag into the stream's sample FIFO, or None
    when none comes within `limit` radio cycles. Also returns whether every flagged lane carries the frame tag.

    The ports are sampled at the falling packet edge, so the write takes place at the next rising edge, on
    the radio cycle returned or a later one."""
    unpack = env.dut.u_unpack
    begin = env.radio_cycle()
    while env.radio_cycle() - begin < limit:
        await FallingEdge(env.dut.clk_pkt_i)
        if int(unpack.fifo_wr_valid_o.value) and int(unpack.fifo_wr_stream_o.value) == stream:
            word = int(unpack.fifo_wr_word_o.value)
            flags = word >> FLAG_LSB & 0xF
            if flags:
                return env.radio_cycle(), flags & word >> TAG_LSB == flags
    return None, False


def zeros_between(env, stream, first, last):
    return sum(1 for cycle, i, q in env.duc.samples[stream] if first <= cycle <= last and (i, q) == (0, 0))


async def run_dry(env, stream, extra):
    """Holds the stream's FIFO writes until it strobes a zero, then for `extra` radio cycles more.

    Returns the radio cycles of the hold, of that zero and of the release, or None for the zero when none
    came within DRY_LIMIT cycles."""
    hold = await hold_writes(env, stream)
    seen = len(env.duc.samples[stream])
    dry = None
    while dry is None and env.radio_cycle() - hold < DRY_LIMIT:
        await RisingEdge(env.dut.clk_radio_i)
        dry = next((cycle for cycle, i, q in env.duc.samples[stream][seen:] if (i, q) == (0, 0)), None)
        seen = len(env.duc.samples[stream])
    await env.wait_radio((dry or env.radio_cycle()) + extra)
    return hold, dry, release_writes(env, stream)


def span_faults(model, stream, expected, zeros):
    """Zeros of each guard span against the most the span allows."""
    faults = []
    for number, (span, count) in enumerate(zip(model.guard_spans[stream], zeros)):
        most = sum(1 for want in expected if want.span == number)
        cocotb.log.info(f"stream {stream}: {span.cause} from cycle {span.first} to {span.last}, {count} zeros, "
                        f"at most {most}")
        if count > most:
            faults.append(f"stream {stream}: {count} last-guard zeros after the {span.cause} at cycle {span.first}, "
                          f"at most {most} allowed")
    return faults


def saturation_faults(model, stream, values):
    saturated = len([c for c in model.saturations[stream] if c is not None])
    guarded = len(model.saturations_guarded[stream])
    if not saturated - guarded <= values[CNT_SATURATED] <= saturated:
        return [f"stream {stream}: {values[CNT_SATURATED]} saturations, expected {saturated - guarded} to "
                f"{saturated}"]
    return []


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_early_pulse_spare_engine(dut):
    """Two early pulses on four 3/2 streams at half engine load, each cutting between 1 and B outputs.

    The pulses of frames arm + 2 and arm + 4 come 16 and 39 cycles early, which cuts 6 and 14 outputs of
    the frame before. The inputs to drop are then already in the FIFO, so no strobe may carry a last-guard
    zero and every strobe carries its own sample, through both pulses and the two frames after."""
    frames = 7
    early = [(2, EARLY_EXACT[0]), (4, EARLY_EXACT[1])]
    env, faults, plans, arm, epochs = await start_streams(dut, (3, 2), [0, 3, 5, 6], 71, frames, early)
    if block_load((p.cfg.rate, p.cfg.M) for p in plans) >= 1:
        faults.append("the streams leave the engine no spare cycle")

    await env.wait_radio(epochs[arm + frames] + max(p.cfg.ta for p in plans) + D_ALIGN + 200)
    model = env.model()
    faults += model.warnings
    log_model(model)
    for plan in plans:
        s = plan.stream
        found, zeros, _, expected = check_strobes(env, model, s, frames)
        faults += found
        cuts = [(e.cut, e.exact) for e in model.early_pulses[s]]
        if cuts != [(6, True), (14, True)]:
            faults.append(f"stream {s}: model takes the early pulses as {cuts}, the test needs two exact cases")
        # the exact case fixes the count at none
        most = model.guard_most(s, expected)
        if most:
            faults.append(f"stream {s}: model allows {most} last-guard zeros in the exact case")
        values, start, end = await read_stream_counters(env, s)
        faults += counter_faults(model, s, values, start, end,
                                 skip=(CNT_ZERO_FILLED, CNT_LAST_GUARD, CNT_SATURATED, CNT_ALIGN_ERROR))
        faults += saturation_faults(model, s, values)
        if values[CNT_LAST_GUARD] != most:
            faults.append(f"stream {s}: last-guard counter {values[CNT_LAST_GUARD]}, expected {most}")
        errors = len(model.align_errors(s))
        if values[CNT_ALIGN_ERROR] != errors:
            faults.append(f"stream {s}: alignment error counter {values[CNT_ALIGN_ERROR]}, expected {errors}")
    faults += await irq_faults(env, dut, regs.IRQ_ALIGN_ERROR, regs.IRQ_LAST_GUARD | regs.IRQ_ALIGN_ERROR)
    env.write_pcap("early_pulse_spare_engine.pcap")
    report(env, faults)


async def early_pulse_full_engine(dut, ratio, streams, seed, pcap):
    frames = 5
    env, faults, plans, arm, epochs = await start_streams(dut, ratio, streams, seed, frames,
                                                          [(2, EARLY_FULL)])
    if block_load((p.cfg.rate, p.cfg.M) for p in plans) != 1:
        faults.append("the streams do not fill the engine exactly")

    await env.wait_radio(epochs[arm + frames] + max(p.cfg.ta for p in plans) + D_ALIGN + 200)
    model = env.model()
    faults += model.warnings
    log_model(model)
    total = 0
    for plan in plans:
        s = plan.stream
        found, zeros, unsure, expected = check_strobes(env, model, s, frames)
        if [e.exact for e in model.early_pulses[s]] != [False]:
            faults.append(f"stream {s}: model takes the early pulse as {model.early_pulses[s]}")
        faults += found + span_faults(model, s, expected, zeros)
        total += sum(zeros)
        values, start, end = await read_stream_counters(env, s)
        faults += counter_faults(model, s, values, start, end,
                                 skip=(CNT_ZERO_FILLED, CNT_LAST_GUARD, CNT_SATURATED, CNT_ALIGN_ERROR))
        faults += saturation_faults(model, s, values)
        if not sum(zeros) <= values[CNT_LAST_GUARD] <= sum(zeros) + unsure:
            faults.append(f"stream {s}: last-guard counter {values[CNT_LAST_GUARD]}, {sum(zeros)} zeros seen")
        errors = len(model.align_errors(s))
        if values[CNT_ALIGN_ERROR] != errors:
            faults.append(f"stream {s}: alignment error counter {values[CNT_ALIGN_ERROR]}, expected {errors}")
    expected_irq = regs.IRQ_ALIGN_ERROR | (regs.IRQ_LAST_GUARD if total else 0)
    faults += await irq_faults(env, dut, expected_irq, regs.IRQ_LAST_GUARD | regs.IRQ_ALIGN_ERROR)
    env.write_pcap(pcap)
    report(env, faults)


def guard_counter_faults(stream, values, zeros, unsure):
    if not zeros <= values[CNT_LAST_GUARD] <= zeros + unsure:
        return [f"stream {stream}: last-guard counter {values[CNT_LAST_GUARD]}, {zeros} zeros seen"]
    return []


async def underrun_faults(env, faults, plans, frames, arm, epochs, stream, holds, zero_faults, pcap):
    """After the last frame, every strobe and counter against the model with the stream's holds as underruns.

    zero_faults(stream, zeros) adds the test's own checks of the zeros of each guard span."""
    await env.wait_radio(epochs[arm + frames] + max(p.cfg.ta for p in plans) + D_ALIGN + 200)
    model = env.model()
    for hold, release in holds:
        model.underrun(stream, hold, release + REFILL)
    faults += model.warnings
    log_model(model)
    total = 0
    for plan in plans:
        s = plan.stream
        found, zeros, unsure, expected = check_strobes(env, model, s, frames)
        faults += found + span_faults(model, s, expected, zeros)
        faults += zero_faults(s, zeros)
        total += sum(zeros)
        values, start, end = await read_stream_counters(env, s)
        faults += counter_faults(model, s, values, start, end,
                                 skip=(CNT_ZERO_FILLED, CNT_LAST_GUARD, CNT_SATURATED, CNT_ALIGN_ERROR))
        faults += saturation_faults(model, s, values)
        faults += guard_counter_faults(s, values, sum(zeros), unsure)
        if values[CNT_ALIGN_ERROR] != 0:
            faults.append(f"stream {s}: alignment error counter {values[CNT_ALIGN_ERROR]} after underruns alone")
    faults += await irq_faults(env, env.dut, regs.IRQ_LAST_GUARD if total else 0,
                               regs.IRQ_LAST_GUARD | regs.IRQ_ALIGN_ERROR)
    env.write_pcap(pcap)
    report(env, faults)


async def underrun_full_engine(dut, ratio, streams, seed, pcap):
    frames = 5
    env, faults, plans, arm, epochs = await start_streams(dut, ratio, streams, seed, frames)
    if block_load((p.cfg.rate, p.cfg.M) for p in plans) != 1:
        faults.append("the streams do not fill the engine exactly")

    # one underrun in each of frames arm + 1 and arm + 2, then two whole frames
    holds = []
    for rel, extra in zip((1, 2), UNDERRUNS):
        await env.wait_radio(epochs[arm + rel] + P // 3)
        hold, dry, release = await run_dry(env, STREAM_UNDER_TEST, extra)
        if dry is None:
            faults.append(f"stream {STREAM_UNDER_TEST} sent no zero within {DRY_LIMIT} cycles of the hold")
        cocotb.log.info(f"stream {STREAM_UNDER_TEST}: writes held from cycle {hold}, first zero at {dry}, "
                        f"released at {release}")
        holds.append((hold, release))

    def zero_faults(s, zeros):
        if s == STREAM_UNDER_TEST and 0 in zeros:
            return [f"stream {s}: an underrun without a last-guard zero ({zeros} per span)"]
        return []

    await underrun_faults(env, faults, plans, frames, arm, epochs, STREAM_UNDER_TEST, holds, zero_faults, pcap)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_early_pulse_eight_streams_3_2(dut):
    """Eight 3/2 streams fill the engine and the pulse of frame arm + 2 comes 24 cycles early.

    Nine outputs are cut and the engine has no spare cycle, so last-guard zeros may fall from the new frame's
    first strobe S0 to S0 + 18 + 160 and on one strobe more for the refill. Every other strobe is bit-exact,
    to the end of the two frames after, and the last-guard counter equals the zeros seen."""
    await early_pulse_full_engine(dut, (3, 2), list(range(8)), 72, "early_pulse_eight_streams_3_2.pcap")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_early_pulse_four_streams_4_1(dut):
    """Four 4/1 streams fill the engine and the pulse of frame arm + 2 comes 24 cycles early.

    At 4/1 B is below 1, so no early pulse is an exact case. Last-guard zeros may fall from S0 to
    S0 + 24 + 160 and on one strobe more, and every other strobe is bit-exact."""
    await early_pulse_full_engine(dut, (4, 1), [1, 3, 5, 6], 73, "early_pulse_four_streams_4_1.pcap")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_underrun_eight_streams_3_2(dut):
    """Eight 3/2 streams fill the engine and stream 3 runs dry for about 90 and about 400 cycles.

    No traffic at the ports can empty a FIFO, so the testbench shows unpack no free words in stream 3's
    sample FIFO until stream 3 strobes its first zero and for 90 (then 400) radio cycles more, with both
    clocks running. The FIFO's read side is not seen, so we take the underrun's a and b conservatively: the
    FIFO runs dry no sooner than the hold and is refilled within REFILL cycles of the release. Zeros may fall
    on stream 3's strobes from a to E = b + ceil((b - a) x (M + 1) / (M x (cps - 1) - 1)) + 160 and on one
    strobe more. Every other strobe of stream 3, and every strobe of the other streams, is bit-exact to the
    end of the two frames after, and each last-guard counter equals the zeros seen."""
    await underrun_full_engine(dut, (3, 2), list(range(8)), 74, "underrun_eight_streams_3_2.pcap")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_underrun_four_streams_4_1(dut):
    """Four 4/1 streams fill the engine and stream 3 runs dry for about 90 and about 400 cycles.

    The underruns are made and checked as in test_underrun_eight_streams_3_2."""
    await underrun_full_engine(dut, (4, 1), [1, 3, 5, 6], 75, "underrun_four_streams_4_1.pcap")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_short_underrun_spare_engine(dut):
    """Two 3/2 streams leave the engine idle cycles and stream 0 runs dry just long enough to owe a sample.

    The streams have the same delay drop and advances a whole number of blocks apart, so their blocks meet
    at the engine in steady state and stream 0's meet stream 1's requests while it catches up. We first hold
    stream 0's FIFO writes until its first zero, then repeat the hold, each time from the same phase of the
    block period, with spans searched for the shortest that gives a zero. That hold ends one cycle after
    one that gave none, so stream 0 owes at most underrun_debt_most(cfg, 1) samples, fewer than L. With idle
    engine cycles no skip goes past the debt, so that underrun must give as many zeros as it owes, from 1 to
    that bound, where a whole-block skip would give L. Every hold is an underrun from a to b as in
    test_underrun_eight_streams_3_2, and every other strobe of both streams is bit-exact."""
    frames = 5
    stream, other = 0, 1
    env, faults, plans, arm, epochs = await start_streams(dut, (3, 2), [stream, other], 76, frames,
                                                          in_phase=True)
    cfg = plans[0].cfg
    full = block_load((p.cfg.rate, p.cfg.M) for p in plans) >= 1
    if full:
        faults.append("the streams leave the engine no idle cycle")
    debt_most = underrun_debt_most(cfg, 1)
    zeros_most = max(guard_zeros(cfg, owed, full)[1] for owed in range(1, debt_most + 1))
    if zeros_most >= cfg.L:
        faults.append(f"the model allows {zeros_most} zeros for the shortest underrun, no fewer than L")

    # attempt slots from frame arm + 1 on, all on one phase of the block period and clear of the frame starts
    slots = [epochs[f] + ATTEMPT_FIRST + n * ATTEMPT_GAP for f in range(arm + 1, arm + frames)
             for n in range((P - ATTEMPT_FIRST - 600) // ATTEMPT_GAP)]
    holds = []
    seen = {}

    async def attempt(span=None):
        start = slots[len(holds)]
        await env.wait_radio(start)
        if span is None:
            hold, dry, release = await run_dry(env, stream, 0)
            span = None if dry is None else release - hold
        else:
            hold = await hold_writes(env, stream)
            await env.wait_radio(start + span)
            release = release_writes(env, stream)
        holds.append((hold, release))
        await env.wait_radio(start + ATTEMPT_GAP - 1)
        zeros = zeros_between(env, stream, hold, start + ATTEMPT_GAP - 1)
        cocotb.log.info(f"stream {stream}: writes held from cycle {hold} to {release}, {zeros} zeros")
        if span is not None:
            seen[span] = (len(holds) - 1, zeros)
        return span, zeros

    # the probe runs until the first zero, then a coarse and a halving search from below
    dry_span, _ = await attempt()
    if dry_span is None or dry_span > ATTEMPT_GAP // 2:
        faults.append(f"stream {stream}: the first zero came {dry_span} cycles into the hold, the attempts "
                      f"leave room for {ATTEMPT_GAP // 2}")
        report(env, faults)
    low = max(1, dry_span - 7 * COARSE_STEP)
    while (await attempt(low))[1]:
        if low == 1 or len(holds) >= len(slots) - 8:
            faults.append(f"stream {stream}: a hold of {low} cycles already gives zeros")
            report(env, faults)
        low = max(1, low - 2 * COARSE_STEP)
    high = low + COARSE_STEP
    while not (await attempt(high))[1]:
        low, high = high, high + COARSE_STEP
        if high > dry_span or len(holds) >= len(slots) - 5:
            faults.append(f"stream {stream}: no hold shorter than the probe's {dry_span} cycles gave a zero")
            report(env, faults)
    while high - low > 1:
        middle = (low + high) // 2
        if (await attempt(middle))[1]:
            high = middle
        else:
            low = middle
    cocotb.log.info(f"stream {stream}: holds of {low} cycles give no zero, of {high} cycles "
                    f"{seen[high][1]} zeros")

    def zero_faults(s, zeros):
        shortest = zeros[seen[high][0]] if s == stream else None
        if shortest is not None and not 1 <= shortest <= zeros_most:
            return [f"stream {s}: {shortest} last-guard zeros for a hold of {high} cycles, one cycle longer than "
                    f"one that gave none, expected 1 to {zeros_most} (no skip past the debt)"]
        return []

    await underrun_faults(env, faults, plans, frames, arm, epochs, stream, holds, zero_faults,
                          "short_underrun_spare_engine.pcap")
