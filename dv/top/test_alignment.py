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
from cocotb.triggers import RisingEdge  # noqa: E402

import regs  # noqa: E402
from bby_model import CNT_ALIGN_ERROR, CNT_LAST_GUARD, CNT_SATURATED, CNT_ZERO_FILLED  # noqa: E402
from ecpri import PACK_16, PACK_BFP9, PACK_BFP12  # noqa: E402
from playout import StreamConfig  # noqa: E402
from resampler import D_ALIGN, block_load, design_taps  # noqa: E402
from stimulus import (EARLY, LATE, StreamPlan, build_messages, counter_faults, program_stream,  # noqa: E402
                      read_stream_counters)
from test_scenarios import irq_faults, schedule  # noqa: E402
from test_top import bring_up, log_model, report  # noqa: E402

P = 13440
TIMEOUT_US = 3000
# 16 and 39 cycles early cut 6 and 14 outputs of a 3/2 frame at 122.88 Msps, inside B = 14
EARLY_EXACT = (16, 39)
# 24 cycles early cut 9 outputs at 3/2 and 24 at 4/1
EARLY_FULL = 24
UNDERRUNS = (90, 400)
# The specification gives no time from a restart of the packet clock to the FIFO. We allow the decision
# bound's 56 cycles and the crossing's 3, rounded up to 64, for the first word to reach the radio side.
REFILL = 64
STREAM_UNDER_TEST = 3


def stream_plans(ratio, streams, arm):
    L, M = ratio
    packings = [PACK_16, PACK_BFP9, PACK_BFP12]
    plans = []
    for n, stream in enumerate(streams):
        cfg = StreamConfig(rate=0, packing=packings[n % 3], L=L, M=M, coef_set=0 if n % 2 else 6, K=n % 5,
                           early=EARLY, late=LATE, ta=100 + 173 * n, arm=arm, gain=0x20000 - 0x800 * n)
        plans.append(StreamPlan(stream, cfg, n % 2, 0x0700 + stream, n, 240, amplitude=9000))
    return plans


async def start_streams(dut, ratio, streams, seed, frames, early=()):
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
    plans = stream_plans(ratio, streams, arm)
    for plan in plans:
        await program_stream(env, plan)
    await env.write(regs.IRQ_ENABLE, regs.IRQ_LAST_GUARD | regs.IRQ_ALIGN_ERROR)
    sends = []
    for plan in plans:
        sends += schedule(plan, build_messages(plan, range(arm, arm + frames), rng, P), epochs, rng, jitter=4000)
    cocotb.start_soon(env.send_at(sends))
    return env, faults, plans, arm, epochs


async def underrun(env, stream, extra):
    """Stops the packet clock until `stream` strobes a zero, then for `extra` radio cycles more.

    Returns the radio cycles of the stop, of that zero and of the restart, or None for the zero when none
    came within 5,000 cycles."""
    stop = await env.stop_pkt_clock()
    seen = len(env.duc.samples[stream])
    dry = None
    while dry is None and env.radio_cycle() - stop < 5000:
        await RisingEdge(env.dut.clk_radio_i)
        dry = next((cycle for cycle, i, q in env.duc.samples[stream][seen:] if (i, q) == (0, 0)), None)
        seen = len(env.duc.samples[stream])
    await env.wait_radio((dry or env.radio_cycle()) + extra)
    return stop, dry, env.restart_pkt_clock()


def check_strobes(env, model, stream, frames):
    """Strobes of `frames` frames from the arm frame on against the model.

    A strobe must fall on its model cycle and carry the model's sample, or (0, 0) where the model allows a
    last-guard zero. Returns the faults, the zeros seen per guard span, the guard-allowed strobes whose
    own sample is (0, 0) and the expected strobes."""
    expected = model.outputs(stream, frames)
    got = env.duc.samples[stream]
    faults = []
    if len(got) < len(expected):
        faults.append(f"stream {stream}: {len(got)} strobes seen, expected at least {len(expected)}")
    zeros = [0] * len(model.guard_spans[stream])
    unsure = bad = 0
    for k, (want, seen) in enumerate(zip(expected, got)):
        cycle, i, q = seen
        if cycle != want.cycle:
            faults.append(f"stream {stream} strobe {k}: at cycle {cycle}, expected cycle {want.cycle}")
            break
        if (i, q) == (want.i, want.q):
            unsure += want.guard_allowed and (i, q) == (0, 0)
            continue
        if want.guard_allowed and (i, q) == (0, 0):
            zeros[want.span] += 1
            continue
        bad += 1
        if bad <= 5:
            faults.append(f"stream {stream} strobe {k} at cycle {cycle}: ({i}, {q}), expected ({want.i}, {want.q})"
                          + (" where no zero is allowed" if (i, q) == (0, 0) else ""))
    if bad > 5:
        faults.append(f"stream {stream}: {bad} strobes differ in all")
    cocotb.log.info(f"stream {stream}: {min(len(got), len(expected))} strobes compared, {bad} differ, "
                    f"last-guard zeros per span {zeros}")
    return faults, zeros, unsure, expected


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


async def underrun_full_engine(dut, ratio, streams, seed, pcap):
    frames = 5
    env, faults, plans, arm, epochs = await start_streams(dut, ratio, streams, seed, frames)
    if block_load((p.cfg.rate, p.cfg.M) for p in plans) != 1:
        faults.append("the streams do not fill the engine exactly")

    # one underrun in each of frames arm + 1 and arm + 2, then two whole frames
    stops = []
    for rel, extra in zip((1, 2), UNDERRUNS):
        await env.wait_radio(epochs[arm + rel] + P // 3)
        stop, dry, restart = await underrun(env, STREAM_UNDER_TEST, extra)
        if dry is None:
            faults.append(f"stream {STREAM_UNDER_TEST} sent no zero within 5,000 cycles of the packet clock stop")
        cocotb.log.info(f"packet clock stopped at cycle {stop}, stream {STREAM_UNDER_TEST} first zero at {dry}, "
                        f"restarted at {restart}")
        stops.append((stop, restart))

    await env.wait_radio(epochs[arm + frames] + max(p.cfg.ta for p in plans) + D_ALIGN + 200)
    model = env.model()
    for plan in plans:
        for stop, restart in stops:
            model.underrun(plan.stream, stop, restart + REFILL)
    faults += model.warnings
    log_model(model)
    for plan in plans:
        s = plan.stream
        found, zeros, _, expected = check_strobes(env, model, s, frames)
        faults += found + span_faults(model, s, expected, zeros)
        values, start, end = await read_stream_counters(env, s)
        faults += counter_faults(model, s, values, start, end,
                                 skip=(CNT_ZERO_FILLED, CNT_LAST_GUARD, CNT_SATURATED, CNT_ALIGN_ERROR))
        faults += saturation_faults(model, s, values)
        cocotb.log.info(f"stream {s}: last-guard counter {values[CNT_LAST_GUARD]}, {sum(zeros)} zeros seen")
        if values[CNT_ALIGN_ERROR] != 0:
            faults.append(f"stream {s}: alignment error counter {values[CNT_ALIGN_ERROR]} after underruns alone")
    faults += await irq_faults(env, dut, regs.IRQ_LAST_GUARD, regs.IRQ_LAST_GUARD | regs.IRQ_ALIGN_ERROR)
    env.write_pcap(pcap)
    report(env, faults)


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

    No input at the ports can empty one stream's FIFO, because playout decides far ahead of the strobes,
    so the testbench stops the packet clock. Every stream then drains. The clock starts again 90 (then 400)
    radio cycles after stream 3 strobes its first zero. The FIFO runs dry no sooner than the stop and is
    taken to be refilled within REFILL cycles of the restart, and these two cycles are the underrun's a and b.
    Zeros may fall on strobes from a to E = b + ceil((b - a) x (M + 1) / (M x (cps - 1) - 1)) + 160 and on
    one strobe more, and every other strobe of every stream is bit-exact to the end of the two frames after.

    Note that the radio side's event counts cross on a packet clock that is taken to be the faster one, so
    the last-guard counter is logged but not compared, because it cannot follow the zeros sent while the
    packet clock is stopped."""
    await underrun_full_engine(dut, (3, 2), list(range(8)), 74, "underrun_eight_streams_3_2.pcap")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_underrun_four_streams_4_1(dut):
    """Four 4/1 streams fill the engine and stream 3 runs dry for about 90 and about 400 cycles.

    The underruns are made and checked as in test_underrun_eight_streams_3_2."""
    await underrun_full_engine(dut, (4, 1), [1, 3, 5, 6], 75, "underrun_four_streams_4_1.pcap")
