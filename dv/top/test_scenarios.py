import random
import sys
from dataclasses import replace

# Heavy imports with cocotb's assertion rewriting off, as in test_top.
_rewriters = [hook for hook in sys.meta_path if type(hook).__name__ == "AssertionRewritingHook"]
for _hook in _rewriters:
    sys.meta_path.remove(_hook)
import scapy.all  # noqa: E402, F401
import scipy.signal  # noqa: E402, F401
sys.meta_path[:0] = _rewriters

import cocotb  # noqa: E402
from cocotb.triggers import Timer  # noqa: E402

import regs  # noqa: E402
from bby_model import BbyModel  # noqa: E402
from ecpri import PACK_16, PACK_BFP9, PACK_BFP12  # noqa: E402
from playout import CLASS_DISABLED, LATE_MIN, StreamConfig  # noqa: E402
from resampler import D_ALIGN, block_load, design_taps  # noqa: E402
from stimulus import (EARLY, LATE, StreamPlan, build_messages, check_strobes, counter_faults,  # noqa: E402
                      packet_of, program_stream, read_stream_counters)
from test_top import bring_up, log_model, report  # noqa: E402

P = 13440
LEAD = 30000
JITTER = 1500
TIMEOUT_US = 3000
CNT_LAST_GUARD = 9
CNT_ALIGN_ERROR = 11
STATUS_STOPPED = 1 << 0
STATUS_ALIGN_ERROR = 1 << 1
STATUS_ARM_MISSED = 1 << 2
# Most input samples a stream can have skipped by its first strobe after a pulse are a full sample FIFO
# and output buffer, plus what unpack delivers at four samples per packet cycle (about five per radio cycle).
SKIP_REACH = 64 + 32


def least_late(L, M, K, cps):
    """Least late limit the enable checks allow: L x (late - LATE_MIN) >= K x M x cps."""
    return LATE_MIN + -(-K * M * cps // L)


def schedule(plan, messages, epochs, rng, lead=LEAD, jitter=JITTER, skip=()):
    """(send cycle, port, packet, bad_fcs) per message, `lead` cycles ahead of its air time on the pulses
    actually driven (epochs: frame number to pulse cycle)."""
    out = []
    for message in messages:
        if message.seq in skip:
            continue
        air = epochs[message.frame] + message.index * plan.cfg.cps + plan.cfg.ta
        out.append((air - lead - rng.randint(-jitter, jitter), plan.port, packet_of(plan, message), False))
    return out


def span_model(env, spans, coefs, arrivals, until, load=None, since=None):
    """Model of the streams in `spans` (stream: (cfg, enable cycle, stop cycle or None)) on the given
    arrivals, with coefficient sets as they were during those spans. `load` is a frame number load as
    (value, cycle of the pulse that takes it), and `since` the first pulse to take."""
    model = BbyModel(env.period)
    for (port, entry), (eaxc_id, stream, valid) in env.eaxc.items():
        model.set_eaxc(port, entry, eaxc_id, stream, valid)
    for coef_set, taps in coefs.items():
        model.set_coefficients(coef_set, taps)
    for stream, (cfg, enable, stop) in spans.items():
        model.enable(stream, cfg, enable)
        if stop is not None:
            model.stop(stream, stop)
    for cycle in env.timing.pulses:
        if since is not None and cycle < since:
            continue
        if load is not None and cycle == load[1]:
            model.timebase.load(load[0])
        model.pulse(cycle)
    for arrival in arrivals:
        model.add_frame(arrival.port, arrival.data, arrival.bad_fcs, arrival.time)
    return model.run(until=until)


async def wait_stopped(env, mask, limit_us=20):
    for _ in range(limit_us * 5):
        if await env.read(regs.STREAM_STOPPED) & mask == mask:
            return True
        await Timer(200, "ns")
    return False


async def irq_faults(env, dut, expected, enabled):
    """IRQ_STATUS must hold exactly `expected`; irq_o follows the enabled bits; then every bit is cleared."""
    faults = []
    irq = await env.read(regs.IRQ_STATUS)
    if irq != expected:
        faults.append(f"IRQ_STATUS {irq:#x}, expected {expected:#x}")
    await env.clocks(4)
    if int(dut.irq_o.value) != int(bool(irq & enabled)):
        faults.append(f"irq_o is {dut.irq_o.value} with IRQ_STATUS {irq:#x} and IRQ_ENABLE {enabled:#x}")
    if irq:
        await env.write(regs.IRQ_STATUS, irq)
        await env.clocks(4)
        left = await env.read(regs.IRQ_STATUS)
        if left & irq:
            faults.append(f"IRQ_STATUS {left:#x} after writing {irq:#x} to clear it")
        if int(dut.irq_o.value) != 0:
            faults.append("irq_o still high after IRQ_STATUS was cleared")
    return faults


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_early_and_late_pulse(dut):
    """A pulse three quarters of a frame early and one 3,000 cycles late on two running streams."""
    env, first, faults = await bring_up(dut, P)
    rng = random.Random(41)
    arm = await env.frame_now() + 2
    late_by = 3000

    # frame arm + 2 starts early, frame arm + 4 late, the rest on time
    epochs = {f: first + f * P for f in range(arm + 2)}
    epochs[arm + 2] = epochs[arm + 1] + P // 4
    epochs[arm + 3] = epochs[arm + 2] + P
    epochs[arm + 4] = epochs[arm + 3] + P + late_by
    for f in range(arm + 5, arm + 8):
        epochs[f] = epochs[f - 1] + P
    env.timing.schedule([epochs[f] for f in range(1, arm + 8)], then_every=P)

    await env.set_coefficients(1, design_taps(3, 2, 24))
    await env.set_coefficients(4, design_taps(2, 1, 32))
    plans = [
        StreamPlan(2, StreamConfig(rate=0, packing=PACK_16, L=3, M=2, coef_set=1, K=1, early=EARLY, late=LATE,
                                   ta=40, arm=arm), 0, 0x0202, 0, 336, amplitude=8000),
        StreamPlan(5, StreamConfig(rate=2, packing=PACK_BFP12, L=2, M=1, coef_set=4, K=0, early=EARLY, late=LATE,
                                   ta=0, arm=arm), 1, 0x0505, 3, 120, amplitude=8000),
    ]
    for plan in plans:
        await program_stream(env, plan)
    irq_enable = regs.IRQ_ALIGN_ERROR | regs.IRQ_LAST_GUARD
    await env.write(regs.IRQ_ENABLE, irq_enable)

    frames = 6
    sends = []
    for plan in plans:
        messages = build_messages(plan, range(arm, arm + frames), rng, P)
        sends += schedule(plan, messages, epochs, rng)
    cocotb.start_soon(env.send_at(sends))

    # one alignment error between the two odd pulses
    await env.wait_radio(epochs[arm + 3] + 2000)
    between = {plan.stream: await env.read_counter(regs.stream_counter(plan.stream, CNT_ALIGN_ERROR))
               for plan in plans}

    await env.wait_radio(epochs[arm + frames] + 2 * D_ALIGN + 200)
    model = env.model()
    faults += model.warnings
    log_model(model)
    total_zeros = 0
    for plan in plans:
        s, cfg = plan.stream, plan.cfg
        found, spans, unsure, expected = check_strobes(env, model, s, frames)
        zeros = sum(spans)
        faults += found
        total_zeros += zeros

        # the early frame's first strobe cannot find its sample 0 yet
        first_early = next(k for k, want in enumerate(expected) if want.cycle >= epochs[arm + 2] + cfg.ta + D_ALIGN)
        owed = (P - (epochs[arm + 2] - epochs[arm + 1])) // cfg.cps
        reach = SKIP_REACH + 5 * (cfg.ta + D_ALIGN)
        got = env.duc.samples[s]
        if owed > reach and first_early < len(got) and got[first_early][1:] != (0, 0):
            faults.append(f"stream {s}: first strobe of the early frame at cycle {got[first_early][0]} carries "
                          f"{got[first_early][1:]}, expected a last-guard zero ({owed} input samples owed)")
        if zeros == 0:
            faults.append(f"stream {s}: no last-guard zero after the early pulse")

        errors = model.align_errors(s)
        if between[s] != len(model.align_errors(s, epochs[arm + 3] + 1000)):
            faults.append(f"stream {s}: {between[s]} alignment errors after the early pulse, expected 1")
        values, start, end = await read_stream_counters(env, s)
        faults += counter_faults(model, s, values, start, end, skip=(7, CNT_LAST_GUARD, CNT_ALIGN_ERROR))
        if not zeros <= values[CNT_LAST_GUARD] <= zeros + unsure:
            faults.append(f"stream {s}: last-guard counter {values[CNT_LAST_GUARD]}, {zeros} guard zeros seen")
        if values[CNT_ALIGN_ERROR] != len(errors):
            faults.append(f"stream {s}: alignment error counter {values[CNT_ALIGN_ERROR]}, expected {len(errors)}")

        status = await env.read(regs.stream_reg(s, regs.STREAM_STATUS))
        if status != STATUS_ALIGN_ERROR:
            faults.append(f"stream {s}: STATUS {status:#x}, expected ALIGN_ERROR alone")
        await env.write(regs.stream_reg(s, regs.STREAM_STATUS), STATUS_ALIGN_ERROR)
        status = await env.read(regs.stream_reg(s, regs.STREAM_STATUS))
        if status != 0:
            faults.append(f"stream {s}: STATUS {status:#x} after ALIGN_ERROR was cleared")

    expected_irq = regs.IRQ_ALIGN_ERROR | (regs.IRQ_LAST_GUARD if total_zeros else 0)
    faults += await irq_faults(env, dut, expected_irq, irq_enable)
    env.write_pcap("early_and_late_pulse.pcap")
    report(env, faults)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_withheld_messages(dut):
    """Messages withheld across a frame boundary, two streams at their least late limit: zero fill by time, no last guard."""
    env, first, faults = await bring_up(dut, P)
    rng = random.Random(42)
    arm = await env.frame_now() + 2
    epochs = {f: first + f * P for f in range(arm + 8)}

    await env.set_coefficients(2, design_taps(5, 4, 40))
    await env.set_coefficients(0, design_taps(1, 1, 16))
    await env.set_coefficients(5, design_taps(1, 7, 48))
    plans = [
        StreamPlan(4, StreamConfig(rate=1, packing=PACK_BFP12, L=5, M=4, coef_set=2, K=3, early=EARLY,
                                   late=least_late(5, 4, 3, 8), ta=500, arm=arm), 1, 0x0404, 2, 240),
        StreamPlan(1, StreamConfig(rate=0, packing=PACK_16, L=1, M=1, coef_set=0, K=0, early=EARLY, late=LATE,
                                   ta=100, arm=arm, gain=0x1C000), 0, 0x0101, 7, 336),
        # A delay drop of 63 outputs at 1/7 needs every input 1,764 cycles before its air time, so the
        # least late limit the enable allows leaves the gate just LATE_MIN - G + D_align ahead of that need.
        StreamPlan(6, StreamConfig(rate=0, packing=PACK_16, L=1, M=7, coef_set=5, K=63, early=EARLY,
                                   late=least_late(1, 7, 63, 4), ta=200, arm=arm), 0, 0x0106, 9, 240),
    ]
    # stream 4: the last two messages of the arm frame and the first four of the next
    # stream 1: the last two of frame arm + 1 and the first eight of frame arm + 2
    # stream 6: six in the middle of frame arm + 1
    withheld = {4: set(range(5, 11)), 1: set(range(18, 28)), 6: set(range(16, 22))}
    leads = {4: 20000, 1: LEAD, 6: 20000}
    # One cycle below the least late limit is refused
    tight = plans[2]
    await env.set_eaxc(tight.port, tight.entry, tight.eaxc_id, tight.stream)
    await env.configure(tight.stream, replace(tight.cfg, late=tight.cfg.late - 1))
    if not await env.try_write(regs.stream_reg(tight.stream, regs.ENABLE), 1):
        faults.append(f"stream {tight.stream}: enable accepted with the late limit below LATE_MIN + K x M x cps / L")

    for plan in plans:
        await program_stream(env, plan)
    await env.write(regs.IRQ_ENABLE, regs.IRQ_LAST_GUARD | regs.IRQ_ALIGN_ERROR)

    frames = 4
    sends = []
    for plan in plans:
        messages = build_messages(plan, range(arm, arm + frames), rng, P)
        sends += schedule(plan, messages, epochs, rng, lead=leads[plan.stream], skip=withheld[plan.stream])
    cocotb.start_soon(env.send_at(sends))

    # the zeros of both gaps are settled here and the zeros after the last message have not begun
    s1 = plans[1].cfg
    await env.wait_radio(epochs[arm + 2] + 2688 * s1.cps + s1.ta + 2500)
    reads = {plan.stream: await read_stream_counters(env, plan.stream) for plan in plans}

    await env.wait_radio(epochs[arm + frames] + 2000 + D_ALIGN)
    model = env.model()
    faults += model.warnings
    log_model(model)
    for plan in plans:
        s = plan.stream
        found, _, _, expected = check_strobes(env, model, s, frames)
        faults += found
        faults += counter_faults(model, s, *reads[s])
        values = reads[s][0]
        if values[7] == 0:
            faults.append(f"stream {s}: no zero-filled sample counted for the withheld messages")
        n_in = plan.cfg.n_in(P)
        gap = [k * plan.size for k in sorted(withheld[s])]
        zero_in = [model.streams[s].input_samples(n_in * frames)[0][p] for p in range(gap[0], gap[-1] + plan.size)]
        if any(zero_in):
            faults.append(f"stream {s}: the model plays data where messages were withheld")
    faults += await irq_faults(env, dut, 0, regs.IRQ_LAST_GUARD | regs.IRQ_ALIGN_ERROR)
    env.write_pcap("withheld_messages.pcap")
    report(env, faults)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_arm_missed(dut):
    """The arm frame's pulse comes before the enable reaches the radio side; a later enable plays bit-exact."""
    env, first, faults = await bring_up(dut, P)
    rng = random.Random(43)
    await env.set_coefficients(5, design_taps(3, 4, 36))
    stream = 6
    mask = 1 << stream
    now = await env.frame_now()
    cfg = StreamConfig(rate=2, packing=PACK_16, L=3, M=4, coef_set=5, K=2, early=EARLY, late=LATE, ta=200,
                       arm=now + 2)
    plan = StreamPlan(stream, cfg, 0, 0x0606, 5, 210)
    await env.set_eaxc(plan.port, plan.entry, plan.eaxc_id, stream)
    await env.configure(stream, cfg)
    await env.write(regs.IRQ_ENABLE, regs.IRQ_ARM_MISSED)

    # Mid-frame the pulses stop. Right after the enable is accepted, frames now + 1 and now + 2 start on the
    # next two radio cycles, before the two-stage run synchronizer can have passed the enable on.
    await env.wait_radio(first + P // 2)
    env.timing.stop()
    await env.write(regs.stream_reg(stream, regs.ENABLE), 1)
    enabled_at = env.radio_cycle()
    env.timing.schedule([enabled_at + 1, enabled_at + 2], then_every=P)

    status = 0
    for _ in range(100):
        status = await env.read(regs.stream_reg(stream, regs.STREAM_STATUS))
        if status & STATUS_ARM_MISSED and status & STATUS_STOPPED:
            break
        await Timer(200, "ns")
    missed_at = env.radio_cycle()
    if status != STATUS_ARM_MISSED | STATUS_STOPPED:
        faults.append(f"stream STATUS {status:#x} 20 us after the missed arm, expected ARM_MISSED and STOPPED")
    if not await wait_stopped(env, mask, 1):
        faults.append("STREAM_STOPPED does not show the stream stopped after the missed arm")
    irq = await env.read(regs.IRQ_STATUS)
    if irq != regs.IRQ_ARM_MISSED:
        faults.append(f"IRQ_STATUS {irq:#x}, expected ARM_MISSED")
    if int(dut.irq_o.value) != 1:
        faults.append("irq_o low with ARM_MISSED set and enabled")

    # a message for the stopped stream is classed disabled
    probe = build_messages(plan, [cfg.arm + 1], rng, P)[0]
    env.send(plan.port, packet_of(plan, probe))
    await env.drain()
    await env.clocks(400)
    counters = await env.stream_counters(stream)
    if counters != [0] * CLASS_DISABLED + [1] + [0] * (11 - CLASS_DISABLED):
        faults.append(f"counters after the missed arm and one probe: {counters}, expected one disabled arrival")

    await env.write(regs.stream_reg(stream, regs.STREAM_STATUS), STATUS_ARM_MISSED)
    await env.write(regs.IRQ_STATUS, regs.IRQ_ARM_MISSED)
    await env.clocks(4)
    status = await env.read(regs.stream_reg(stream, regs.STREAM_STATUS))
    if status != STATUS_STOPPED:
        faults.append(f"stream STATUS {status:#x} after ARM_MISSED was cleared")
    if int(dut.irq_o.value) != 0:
        faults.append("irq_o high after ARM_MISSED was cleared")
    if env.duc.samples[stream]:
        faults.append(f"stream {stream} strobed {len(env.duc.samples[stream])} times after a missed arm, "
                      f"first at cycle {env.duc.samples[stream][0][0]}")

    # a second enable on a later frame
    await env.wait_radio(env.timing.next_pulse(env.radio_cycle()) + 500)
    cut = len(env.mac_monitor.arrivals)
    now = await env.frame_now()
    cfg = StreamConfig(**{**cfg.__dict__, "arm": (now + 2) & 0xFFFF})
    plan.cfg = cfg
    await env.configure(stream, cfg)
    await env.enable(stream, cfg)
    epochs = {cfg.arm + k: env.timing.next_pulse(env.radio_cycle()) + (k + 1) * P for k in range(3)}
    messages = build_messages(plan, [cfg.arm, cfg.arm + 1], rng, P, first_seq=100)
    cocotb.start_soon(env.send_at(schedule(plan, messages, epochs, rng)))
    await env.wait_radio(epochs[cfg.arm + 2] + cfg.ta + D_ALIGN + 200)

    model = env.model(arrivals=env.mac_monitor.arrivals[cut:])
    faults += model.warnings
    log_model(model)
    found = check_strobes(env, model, stream, 2)[0]
    faults += found
    values, start, end = await read_stream_counters(env, stream)
    values[CLASS_DISABLED] -= 1
    faults += counter_faults(model, stream, values, start, end, skip=(7,))
    cocotb.log.info(f"arm missed reported by cycle {missed_at}, enable accepted at cycle {enabled_at}")
    env.write_pcap("arm_missed.pcap")
    report(env, faults)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_reconfigure_running(dut):
    """One stream is stopped mid-frame, reconfigured and enabled again while two others play on."""
    env, first, faults = await bring_up(dut, P)
    rng = random.Random(44)
    arm = await env.frame_now() + 2
    epochs = {f: first + f * P for f in range(arm + 10)}

    await env.set_coefficients(0, design_taps(4, 5, 40))
    await env.set_coefficients(3, design_taps(2, 1, 30))
    await env.set_coefficients(1, design_taps(3, 2, 24))
    first_taps = dict(env.coefs)
    steady = [
        StreamPlan(0, StreamConfig(rate=0, packing=PACK_BFP9, L=4, M=5, coef_set=0, K=2, early=EARLY, late=LATE,
                                   ta=300, arm=arm), 0, 0x0100, 0, 240),
        StreamPlan(7, StreamConfig(rate=1, packing=PACK_16, L=2, M=1, coef_set=3, K=0, early=EARLY, late=LATE,
                                   ta=900, arm=arm), 1, 0x0107, 1, 336),
    ]
    before = StreamPlan(3, StreamConfig(rate=0, packing=PACK_16, L=3, M=2, coef_set=1, K=1, early=EARLY, late=LATE,
                                        ta=500, arm=arm), 0, 0x0103, 2, 240)
    for plan in steady + [before]:
        await program_stream(env, plan)
    first_enable = env.streams[3][1]
    frames = 6

    sends = []
    for plan in steady:
        sends += schedule(plan, build_messages(plan, range(arm, arm + frames), rng, P), epochs, rng)
    stop_at = epochs[arm + 1] + P // 2
    # nothing of stream 3 ends near the stop, where the class may go either way
    for item in schedule(before, build_messages(before, range(arm, arm + 5), rng, P), epochs, rng):
        if not stop_at - 600 < item[0] < stop_at + 300 and item[0] < stop_at + 2000:
            sends.append(item)
    cocotb.start_soon(env.send_at(sends))

    await env.wait_radio(stop_at - 2000)
    await env.write(regs.tap(1, 0), 5, refused=True)
    await env.write(regs.stream_reg(3, regs.CFG), before.cfg.cfg_word(), refused=True)
    await env.wait_radio(stop_at)
    await env.stop(3)
    stopped_write = env.stops[3]
    if not await wait_stopped(env, 1 << 3):
        faults.append("stream 3 did not stop within 20 us")
    stopped_seen = env.radio_cycle()
    await env.wait_radio(stop_at + 2600)

    # new rate, packing, ratio, delay drop, advance and gain, and set 1 rewritten with another tap count
    await env.set_coefficients(1, design_taps(4, 3, 48))
    now = await env.frame_now()
    cut = len(env.mac_monitor.arrivals)
    after = StreamPlan(3, StreamConfig(rate=1, packing=PACK_BFP9, L=4, M=3, coef_set=1, K=5, early=EARLY, late=LATE,
                                       ta=1200, arm=now + 2, gain=0x18000), 0, 0x0103, 2, 120)
    await env.configure(3, after.cfg)
    await env.enable(3, after.cfg)
    restarted = env.streams[3][1]
    sends = schedule(after, build_messages(after, range(after.cfg.arm, after.cfg.arm + 2), rng, P, first_seq=40),
                     epochs, rng)
    cocotb.start_soon(env.send_at(sends))

    end = epochs[arm + frames] + 2000 + D_ALIGN
    await env.wait_radio(end)
    arrivals = env.mac_monitor.arrivals
    spans = {plan.stream: (plan.cfg, env.streams[plan.stream][1], None) for plan in steady}
    whole = span_model(env, {**spans, 3: (before.cfg, first_enable, stopped_write)}, first_taps,
                          arrivals[:cut], env.radio_cycle())
    later = span_model(env, {**spans, 3: (after.cfg, restarted, None)}, env.coefs, arrivals[cut:],
                          env.radio_cycle())
    steady_model = span_model(env, spans, env.coefs, arrivals, env.radio_cycle())
    faults += steady_model.warnings + later.warnings
    faults += [w for w in whole.warnings if w.startswith("stream 3")]
    log_model(steady_model)
    for plan in steady:
        faults += check_strobes(env, steady_model, plan.stream, frames)[0]
        values, start, stop = await read_stream_counters(env, plan.stream)
        faults += counter_faults(steady_model, plan.stream, values, start, stop, skip=(7,))

    # the first span: every strobe a prefix of its model, all those before the stop write, none after
    # the stop has finished
    got = env.duc.samples[3]
    first_span = [s for s in got if s[0] < restarted]
    want = whole.outputs(3, 3)
    for k, (seen, expected) in enumerate(zip(first_span, want)):
        if seen != (expected.cycle, expected.i, expected.q):
            faults.append(f"stream 3 first span, strobe {k}: {seen}, expected "
                          f"{(expected.cycle, expected.i, expected.q)} (ENABLE cleared at cycle {stopped_write})")
            break
    due = sum(1 for expected in want if expected.cycle < stopped_write)
    if len(first_span) < due:
        faults.append(f"stream 3: {len(first_span)} strobes before the stop, {due} due before the stop write")
    tail = [strobe for strobe in first_span if strobe[0] >= stopped_write]
    cocotb.log.info(f"stream 3: stop written at cycle {stopped_write}, seen stopped by cycle {stopped_seen}, "
                    f"{len(tail)} strobes after the write ({sum(1 for t in tail if t[1:] == (0, 0))} zero), "
                    f"last at cycle {tail[-1][0] if tail else None}")
    if first_span and first_span[-1][0] > stopped_seen:
        faults.append(f"stream 3 strobed at cycle {first_span[-1][0]}, after STREAM_STOPPED showed it stopped")

    # the second span, bit-exact from its own arm frame
    env.duc.samples[3] = got[len(first_span):]
    faults += check_strobes(env, later, 3, 2)[0]
    values, start, stop = await read_stream_counters(env, 3)
    first_counts = whole.stream_counters(3)
    values = [v - c for v, c in zip(values, first_counts)]
    faults += counter_faults(later, 3, values, start, stop, skip=(7, 8))
    # How many messages the stop finds stored depends on how long after their gates playout decides,
    # so the discards lie between the model playing out at the gates and as late as it may.
    lagging = whole._play(whole.until, lagging=True)[3]
    most = len(lagging.discarded)
    least = first_counts[8]
    discarded = values[8] + first_counts[8]
    if not least <= discarded <= most:
        faults.append(f"stream 3: {discarded} messages discarded by the stop, expected {least} to {most}")
    cocotb.log.info(f"stream 3: first span counters {first_counts}, {discarded} discarded ({least} to {most})")

    # every cell comes back once the last message has played out
    await env.wait_radio(end + 3000)
    free = await env.read(regs.FREE_CELLS)
    if free != regs.NUM_CELLS:
        faults.append(f"FREE_CELLS {free} after all traffic played out")
    port_totals = [[a + b for a, b in zip(whole.port_counters(p)[:7], later.port_counters(p)[:7])] for p in range(2)]
    for port in range(2):
        values = await env.port_counters(port)
        if values != port_totals[port]:
            faults.append(f"port {port} outcome counters: expected {port_totals[port]}, read {values}")
    saturated = [steady_model.saturations.get(plan.stream) for plan in steady] + [later.saturations.get(3)]
    faults += await irq_faults(env, dut, regs.IRQ_SATURATION if any(saturated) else 0, 0)
    env.write_pcap("reconfigure_running.pcap")
    report(env, faults)


async def full_engine(dut, ratio, streams, seed, pcap):
    env, first, faults = await bring_up(dut, P)
    rng = random.Random(seed)
    arm = await env.frame_now() + 2
    epochs = {f: first + f * P for f in range(arm + 4)}
    L, M = ratio
    await env.set_coefficients(0, design_taps(L, M, 48))
    await env.set_coefficients(6, design_taps(L, M, 33))
    packings = [PACK_16, PACK_BFP9, PACK_BFP12]
    plans = []
    for n, stream in enumerate(streams):
        cfg = StreamConfig(rate=0, packing=packings[n % 3], L=L, M=M, coef_set=0 if n % 2 else 6, K=n % 5,
                           early=EARLY, late=LATE, ta=100 + 173 * n, arm=arm, gain=0x20000 - 0x800 * n)
        plans.append(StreamPlan(stream, cfg, n % 2, 0x0700 + stream, n, 240, amplitude=9000))
    if block_load((p.cfg.rate, p.cfg.M) for p in plans) != 1:
        faults.append("the streams do not fill the resampler exactly")
    for plan in plans:
        await program_stream(env, plan)
    await env.write(regs.IRQ_ENABLE, regs.IRQ_LAST_GUARD | regs.IRQ_ALIGN_ERROR)

    frames = 2
    sends = []
    for plan in plans:
        sends += schedule(plan, build_messages(plan, [arm, arm + 1], rng, P), epochs, rng, jitter=4000)
    cocotb.start_soon(env.send_at(sends))
    await env.wait_radio(epochs[arm + frames] + max(p.cfg.ta for p in plans) + D_ALIGN + 200)
    model = env.model()
    faults += model.warnings
    log_model(model)
    for plan in plans:
        faults += check_strobes(env, model, plan.stream, frames)[0]
        values, start, end = await read_stream_counters(env, plan.stream)
        faults += counter_faults(model, plan.stream, values, start, end, skip=(7,))
    irq = await env.read(regs.IRQ_STATUS)
    if irq & (regs.IRQ_LAST_GUARD | regs.IRQ_ALIGN_ERROR):
        faults.append(f"IRQ_STATUS {irq:#x} at full engine load")
    env.write_pcap(pcap)
    report(env, faults)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_four_streams_4_1(dut):
    """Four streams at 4/1 from 122.88 Msps fill the engine with one output per radio cycle each."""
    await full_engine(dut, (4, 1), [1, 2, 5, 6], 45, "four_streams_4_1.pcap")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_eight_streams_3_2(dut):
    """Eight streams at 3/2 from 122.88 Msps fill the engine."""
    await full_engine(dut, (3, 2), list(range(8)), 46, "eight_streams_3_2.pcap")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_block_rate_limit(dut):
    """Enables whose block rates sum past the radio clock are refused, a sum of exactly the clock is not."""
    env, first, faults = await bring_up(dut, P)
    await env.set_coefficients(0, [1 << 17])

    async def try_enable(stream, rate, M, expect_refused):
        arm = (await env.frame_now() + 4) & 0xFFFF
        cfg = StreamConfig(rate=rate, packing=PACK_16, L=1, M=M, coef_set=0, early=EARLY, late=LATE, ta=100,
                           arm=arm)
        await env.configure(stream, cfg)
        await env.write(regs.stream_reg(stream, regs.ENABLE), 1, refused=expect_refused)
        enable = await env.read(regs.stream_reg(stream, regs.ENABLE))
        stopped = await env.read(regs.STREAM_STOPPED) >> stream & 1
        if expect_refused and (enable or not stopped):
            faults.append(f"stream {stream}: refused enable left ENABLE {enable} and STOPPED {stopped}")
        if not expect_refused and (enable != 1 or stopped):
            faults.append(f"stream {stream}: accepted enable reads ENABLE {enable} and STOPPED {stopped}")

    async def run_phase(accepted, refused):
        running = []
        for stream, (rate, M) in enumerate(accepted):
            running.append((rate, M))
            if block_load(running) > 1:
                raise AssertionError("phase plan exceeds the clock")
            await try_enable(stream, rate, M, False)
        for rate, M in refused:
            if block_load(running + [(rate, M)]) <= 1:
                raise AssertionError("refusal plan fits the clock")
            await try_enable(len(accepted), rate, M, True)
        return running

    # 3/4 + 1/8 + 1/16 + 1/32 + 1/64, then 1/32 more is refused and the last 1/64 fills the clock exactly
    running = await run_phase([(0, 1), (0, 1), (0, 1), (0, 2), (0, 4), (0, 8), (1, 8)], [(2, 2), (0, 1)])
    await try_enable(7, 1, 8, False)
    running.append((1, 8))
    if block_load(running) != 1:
        faults.append("first phase does not sum to the clock")
    for stream in range(8):
        await env.stop(stream)
    if not await wait_stopped(env, 0xFF):
        faults.append("streams did not stop after the first phase")

    # thirds: three streams at 1/4 and three at 1/12 sum to exactly the clock
    running = await run_phase([(0, 1), (0, 1), (0, 1), (0, 3), (0, 3), (0, 3)], [(2, 8), (0, 3)])
    if block_load(running) != 1:
        faults.append("second phase does not sum to the clock")
    # a stream that has stopped no longer counts
    await env.stop(5)
    if not await wait_stopped(env, 1 << 5):
        faults.append("stream 5 did not stop")
    await try_enable(6, 0, 4, False)
    await try_enable(5, 0, 8, True)
    await try_enable(5, 2, 3, False)
    for stream in range(7):
        await env.stop(stream)
    if not await wait_stopped(env, 0xFF):
        faults.append("streams did not stop after the second phase")
    report(env, faults)
