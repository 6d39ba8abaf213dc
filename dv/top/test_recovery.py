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
from cocotb.triggers import Timer  # noqa: E402

import regs  # noqa: E402
from ecpri import PACK_16, PACK_BFP9, PACK_BFP12, RX_NO_CELL  # noqa: E402
from env import PKT_PERIOD_PS, RADIO_PERIOD_PS  # noqa: E402
from mac import READY_EDGES  # noqa: E402
from playout import CLASS_DUPLICATE, CLASS_ON_TIME, StreamConfig  # noqa: E402
from resampler import D_ALIGN, design_taps  # noqa: E402
from stimulus import (EARLY, LATE, StreamPlan, build_messages, check_strobes, counter_faults,  # noqa: E402
                      packet_of, program_stream, read_stream_counters)
from test_exhaustion import (ANCHOR, BURST_LEAD, MESSAGE_SAMPLES, MESSAGES_PER_FRAME,  # noqa: E402
                             P as EXHAUSTION_PERIOD, program_single_tap_streams)
from test_scenarios import schedule, span_model, wait_stopped  # noqa: E402
from test_top import bring_up, log_model, report  # noqa: E402
from timebase import TimeBase  # noqa: E402

P = 13440
TIMEOUT_US = 3000
WRAP_LATE = 6144
WRAP_LEAD = 9000
# shorter period, a multiple of cps x M of both streams
PERIOD_SHORT = 9600


def prefix_faults(env, model, stream, frames, before):
    """Strobes of a stream seen before cycle `before` against the start of the model's output."""
    got = [s for s in env.duc.samples[stream] if s[0] < before]
    want = [(s.cycle, s.i, s.q) for s in model.outputs(stream, frames) if s.cycle < before]
    if got == want:
        cocotb.log.info(f"stream {stream}: {len(got)} strobes before cycle {before} match the model")
        return []
    differ = next((k for k, (a, b) in enumerate(zip(got, want)) if a != b), min(len(got), len(want)))
    return [f"stream {stream}: {len(got)} strobes before cycle {before}, expected {len(want)}; first difference "
            f"at {differ}: seen {got[differ:differ + 1]}, expected {want[differ:differ + 1]}"]


def seen_frames(env, load=None, since=None):
    """The model's frame numbers of the pulses driven so far, with an optional load (value, pulse cycle) and
    first pulse after a radio reset."""
    timebase = TimeBase(env.period)
    for cycle in env.timing.pulses:
        if since is not None and cycle < since:
            continue
        if load is not None and cycle == load[1]:
            timebase.load(load[0])
        timebase.pulse(cycle)
    return timebase


async def frame_now_faults(env, what, load=None, since=None):
    """FRAME_NOW read well after the next pulse against the model's number for that pulse."""
    await env.wait_radio(env.timing.next_pulse(env.radio_cycle()) + 500)
    frame, epoch = seen_frames(env, load, since).latest(env.radio_cycle() - 100)
    now = await env.frame_now()
    faults = [] if now == frame else [f"FRAME_NOW {now:#x} {what}, expected {frame:#x}"]
    return now, epoch, faults


async def played_faults(env, model, streams, frames, base=None):
    """Strobes and arrival counters of each stream against the model, counters less a base where given."""
    faults = []
    for stream in streams:
        faults += check_strobes(env, model, stream, frames)[0]
        values, start, end = await read_stream_counters(env, stream)
        if base is not None:
            values = [v - b for v, b in zip(values, base[stream])]
        faults += counter_faults(model, stream, values, start, end, skip=(7,))
    return faults


async def port_faults(env, model, what, base=None):
    """Outcome counters of both ports against the model, less a base where given."""
    faults = []
    for port in range(2):
        values = await env.port_counters(port)
        if base is not None:
            values = [v - b for v, b in zip(values, base[port])]
        expected = model.port_counters(port)[:7]
        if values != expected:
            faults.append(f"port {port} outcomes {what}: expected {expected}, read {values}")
    return faults


async def drained_faults(env):
    """Every cell back once the traffic has played out."""
    await Timer(10, "us")
    free = await env.read(regs.FREE_CELLS)
    if free != regs.NUM_CELLS:
        return [f"FREE_CELLS {free} after all traffic played out"]
    return []


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_packet_reset_recovery(dut):
    """A packet reset alone in mid-traffic with messages stored, then the streams enabled again and checked."""
    env, first, faults = await bring_up(dut, P)
    rng = random.Random(61)
    arm = await env.frame_now() + 2
    epochs = {f: first + f * P for f in range(arm + 12)}
    await env.set_coefficients(0, design_taps(4, 5, 40))
    await env.set_coefficients(3, design_taps(2, 1, 30))
    plans = [
        StreamPlan(2, StreamConfig(rate=0, packing=PACK_16, L=4, M=5, coef_set=0, K=2, early=EARLY, late=LATE,
                                   ta=300, arm=arm), 0, 0x0202, 1, 240),
        StreamPlan(6, StreamConfig(rate=1, packing=PACK_BFP12, L=2, M=1, coef_set=3, K=0, early=EARLY, late=LATE,
                                   ta=900, arm=arm), 1, 0x0206, 4, 240),
    ]
    for plan in plans:
        await program_stream(env, plan)
    first_coefs = dict(env.coefs)
    first_spans = {plan.stream: (plan.cfg, env.streams[plan.stream][1]) for plan in plans}
    sends = []
    for plan in plans:
        sends += schedule(plan, build_messages(plan, range(arm, arm + 4), rng, P), epochs, rng)
    sender = cocotb.start_soon(env.send_at(sends))

    # packet reset in the middle of frame arm + 1, with the next two frames stored; the radio side runs on
    await env.wait_radio(epochs[arm + 1] + P // 2)
    reset_at = env.radio_cycle()
    dut.rst_pkt_ni.value = 0
    sender.cancel()
    for mac in env.macs:
        mac.clear()
    await env.clocks(12)
    await env.drain(extra_cycles=4)
    await Timer(PKT_PERIOD_PS // 4, "ps")
    dut.rst_pkt_ni.value = 1
    cut = len(env.mac_monitor.arrivals)
    await env.clocks(READY_EDGES + 200)

    # the first span up to the reset, bit-exact
    before = span_model(env, {s: (cfg, enable, reset_at) for s, (cfg, enable) in first_spans.items()},
                        first_coefs, env.mac_monitor.arrivals[:cut], reset_at)
    faults += before.warnings
    for plan in plans:
        faults += prefix_faults(env, before, plan.stream, 2, reset_at)

    # everything back at its reset value
    resets = {regs.FRAME_PERIOD: regs.RESET_PERIOD, regs.FRAME_NOW: 0xFFFF, regs.STATUS: 0,
              regs.FREE_CELLS: regs.NUM_CELLS, regs.HIGH_WATER: 0, regs.IRQ_STATUS: 0, regs.STREAM_STOPPED: 0xFF,
              regs.tap_count(0): 0, regs.tap(3, 5): 0, regs.eaxc_entry(1, 4): 0}
    for plan in plans:
        resets[regs.stream_reg(plan.stream, regs.ENABLE)] = 0
        resets[regs.stream_reg(plan.stream, regs.CFG)] = 0x110
    for addr, value in resets.items():
        seen = await env.read(addr)
        if seen != value:
            faults.append(f"{addr:#06x} reads {seen:#x} after the packet reset, expected {value:#x}")
    for plan in plans:
        counts = await env.stream_counters(plan.stream)
        if any(counts):
            faults.append(f"stream {plan.stream} counters {counts} after the packet reset")
    for port in range(2):
        counts = await env.port_counters(port)
        if any(counts):
            faults.append(f"port {port} counters {counts} after the packet reset")

    # firmware sets up again: period, tables, coefficients, and one stream with a new configuration
    env.eaxc.clear()
    env.coefs.clear()
    env.streams.clear()
    await env.set_period(P)
    for _ in range(100):
        if await env.read(regs.STATUS) & 2 == 0:
            break
    else:
        faults.append("STATUS.UPDATE still set 100 reads after the FRAME_PERIOD write")
    now, pulse, found = await frame_now_faults(env, "at the first pulse after the packet reset")
    faults += found
    quiet_from = reset_at + 8
    await env.set_coefficients(0, design_taps(4, 5, 40))
    await env.set_coefficients(3, design_taps(3, 4, 36))
    arm = (now + 2) & 0xFFFF
    plans = [
        StreamPlan(2, StreamConfig(**{**plans[0].cfg.__dict__, "arm": arm}), 0, 0x0202, 1, 240),
        StreamPlan(6, StreamConfig(rate=0, packing=PACK_BFP9, L=3, M=4, coef_set=3, K=3, early=EARLY, late=LATE,
                                   ta=500, arm=arm, gain=0x18000), 1, 0x0206, 4, 240),
    ]
    for plan in plans:
        await program_stream(env, plan)
    epochs = {(arm + k) & 0xFFFF: pulse + (2 + k) * P for k in range(3)}
    for plan in plans:
        if any(s[0] >= quiet_from for s in env.duc.samples[plan.stream]):
            faults.append(f"stream {plan.stream} strobed between the packet reset and the new enable")
        env.duc.clear(plan.stream)

    # two frames, sequence numbers across the wrap
    sends = []
    for plan in plans:
        sends += schedule(plan, build_messages(plan, [arm, (arm + 1) & 0xFFFF], rng, P, first_seq=240), epochs, rng)
    cocotb.start_soon(env.send_at(sends))
    await env.wait_radio(epochs[(arm + 2) & 0xFFFF] + max(p.cfg.ta for p in plans) + D_ALIGN + 200)
    spans = {plan.stream: (plan.cfg, env.streams[plan.stream][1], None) for plan in plans}
    after = span_model(env, spans, env.coefs, env.mac_monitor.arrivals[cut:], env.radio_cycle())
    faults += after.warnings
    log_model(after)
    faults += await played_faults(env, after, [plan.stream for plan in plans], 2)
    faults += await port_faults(env, after, "after the packet reset")

    # cells back once the last message has played out, nothing raised
    faults += await drained_faults(env)
    saturated = any(after.saturations.get(plan.stream) for plan in plans)
    irq = await env.read(regs.IRQ_STATUS)
    if irq != (regs.IRQ_SATURATION if saturated else 0):
        faults.append(f"IRQ_STATUS {irq:#x}")
    env.write_pcap("packet_reset_recovery.pcap")
    report(env, faults)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_frame_load_wrap(dut):
    """FRAME_LOAD refused while a stream runs, then loaded so a stream plays across frame 0xFFFF to 0 with
    every message sent on both ports at once, over more than one turn of the sequence window."""
    env, first, faults = await bring_up(dut, P)
    rng = random.Random(62)
    arm = await env.frame_now() + 2
    epochs = {f: first + f * P for f in range(arm + 4)}
    await env.set_coefficients(1, design_taps(5, 4, 40))
    await env.set_coefficients(4, design_taps(3, 4, 36))
    running = StreamPlan(1, StreamConfig(rate=0, packing=PACK_16, L=5, M=4, coef_set=1, K=1, early=EARLY, late=LATE,
                                         ta=200, arm=arm), 0, 0x0101, 0, 336)
    await program_stream(env, running)
    cocotb.start_soon(env.send_at(schedule(running, build_messages(running, [arm, arm + 1], rng, P), epochs, rng)))

    # a load and a period written in mid-frame are refused and change nothing
    await env.wait_radio(epochs[arm] + P // 3)
    await env.write(regs.FRAME_LOAD, 0x1234, refused=True)
    await env.write(regs.FRAME_PERIOD, P * 2, refused=True)
    load_read = await env.read(regs.FRAME_LOAD)
    if load_read != 0:
        faults.append(f"FRAME_LOAD reads {load_read:#x} after a refused write")
    faults += (await frame_now_faults(env, "after a refused FRAME_LOAD"))[2]

    # stop once both frames have played, and check the refused load never arrives
    await env.wait_radio(epochs[arm + 2] + running.cfg.ta + D_ALIGN + 200)
    await env.stop(1)
    if not await wait_stopped(env, 1 << 1):
        faults.append("stream 1 did not stop within 20 us")
    faults += (await frame_now_faults(env, "after the stop"))[2]

    # load 0xFFFD in mid-frame; the next pulse takes it
    load = 0xFFFD
    await env.wait_radio(env.timing.next_pulse(env.radio_cycle()) + P // 2)
    await env.write(regs.FRAME_LOAD, load)
    load_pulse = env.timing.next_pulse(env.radio_cycle())
    for _ in range(100):
        if await env.read(regs.STATUS) & 2 == 0:
            break
    else:
        faults.append("STATUS.UPDATE still set 100 reads after the FRAME_LOAD write")
    now, pulse, found = await frame_now_faults(env, "after the load", load=(load, load_pulse))
    faults += found

    # stream 5 from frame 0xFFFF across the wrap, on both ports
    wrap = StreamPlan(5, StreamConfig(rate=1, packing=PACK_BFP9, L=3, M=4, coef_set=4, K=2, early=EARLY,
                                      late=WRAP_LATE, ta=700, arm=(now + 2) & 0xFFFF), 1, 0x0505, 6, 60)
    await env.set_eaxc(0, 9, wrap.eaxc_id, wrap.stream)
    await program_stream(env, wrap)
    frames = [(wrap.cfg.arm + k) & 0xFFFF for k in range(3)]
    epochs = {frame: pulse + (2 + k) * P for k, frame in enumerate(frames + [(wrap.cfg.arm + 3) & 0xFFFF])}
    env.duc.clear(5)
    # 84 messages of 480 cycles, so each window slot is used twice and the sequence numbers wrap. The late
    # limit and lead are short so that no more than 36 messages are ahead of the head even when playout
    # decides as late as it may.
    messages = build_messages(wrap, frames, rng, P, first_seq=220)
    sends = schedule(wrap, messages, epochs, rng, lead=WRAP_LEAD)
    sends += [(cycle, 1 - port, packet, bad) for cycle, port, packet, bad in sends]
    cocotb.start_soon(env.send_at(sends))
    await env.wait_radio(epochs[(wrap.cfg.arm + 3) & 0xFFFF] + wrap.cfg.ta + D_ALIGN + 200)

    spans = {s: (cfg, enable, env.stops.get(s)) for s, (cfg, enable) in env.streams.items()}
    model = span_model(env, spans, env.coefs, env.mac_monitor.arrivals, env.radio_cycle(), load=(load, load_pulse))
    faults += model.warnings
    log_model(model)
    faults += check_strobes(env, model, 5, 3)[0]
    values, start, end = await read_stream_counters(env, 5)
    faults += counter_faults(model, 5, values, start, end, skip=(7,))
    if values[CLASS_DUPLICATE] != len(messages) or values[CLASS_ON_TIME] != len(messages):
        faults.append(f"stream 5: {values[CLASS_ON_TIME]} on time and {values[CLASS_DUPLICATE]} duplicates, "
                      f"{len(messages)} messages sent twice")
    faults += prefix_faults(env, model, 1, 3, env.stops[1])
    faults += await port_faults(env, model, "across the wrap")
    faults += await drained_faults(env)
    env.write_pcap("frame_load_wrap.pcap")
    report(env, faults)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_exhaustion_recovery(dut):
    """Six of eight streams lose their head message while the buffer runs dry, every stream is stopped with the
    buffer full, and four new streams then play bit-exact on the cells given back."""
    period = EXHAUSTION_PERIOD
    env, first, faults = await bring_up(dut, period)
    rng = random.Random(63)
    arm = await env.frame_now() + 2
    plans = await program_single_tap_streams(env, arm)

    # the anchor first, then the higher numbers and last the lower ones; seq 0 only for streams 6 and 7
    frames = list(range(arm, arm + 64 // MESSAGES_PER_FRAME))
    messages = {plan.stream: build_messages(plan, frames, rng, period)[:64] for plan in plans}
    order = [ANCHOR] + list(range(ANCHOR + 1, 64)) + list(range(ANCHOR))
    epoch = first + arm * period
    await env.wait_radio(epoch - BURST_LEAD)
    for seq in order:
        for plan in plans:
            if seq or plan.stream >= 6:
                env.send(plan.port, packet_of(plan, messages[plan.stream][seq]))
    await env.drain()

    # half the arm frame plays by time, then every stream stops with the buffer full
    await env.wait_radio(epoch + period // 2)
    no_cell = sum([(await env.port_counters(port))[RX_NO_CELL] for port in range(2)])
    if no_cell == 0:
        faults.append("no frame dropped for lack of cells")
    peak = await env.read(regs.HIGH_WATER)
    if peak != regs.NUM_CELLS:
        faults.append(f"HIGH_WATER {peak} after the burst, expected every cell")
    for plan in plans:
        await env.stop(plan.stream)
    if not await wait_stopped(env, 0xFF):
        faults.append("streams did not stop within 20 us")
    stopped = max(env.stops.values())
    free = await env.read(regs.FREE_CELLS)
    if free != regs.NUM_CELLS:
        faults.append(f"FREE_CELLS {free} after the streams stopped with the buffer full")
    await env.write(regs.HIGH_WATER, 0)
    cocotb.log.info(f"{no_cell} frames dropped for lack of cells before the stops")

    # four streams on new eAxC IDs, 369-sample messages through a real filter
    before = {s: await env.stream_counters(s) for s in range(8)}
    ports_before = [await env.port_counters(port) for port in range(2)]
    cut = len(env.mac_monitor.arrivals)
    env.streams.clear()
    env.stops.clear()
    await env.set_coefficients(2, design_taps(2, 1, 32))
    now, pulse, found = await frame_now_faults(env, "after the stops")
    faults += found
    arm = (now + 2) & 0xFFFF
    plans = [StreamPlan(s, StreamConfig(rate=1, packing=PACK_16, L=2, M=1, coef_set=2, K=1, early=EARLY, late=LATE,
                                        ta=300 + 150 * k, arm=arm), k % 2, 0x0400 + s, 8 + k, MESSAGE_SAMPLES)
             for k, s in enumerate((1, 3, 4, 6))]
    for plan in plans:
        await program_stream(env, plan)
    for s in range(8):
        late = [strobe for strobe in env.duc.samples[s] if strobe[0] > stopped + 8]
        if late:
            faults.append(f"stream {s} strobed {len(late)} times after its stop, first at cycle {late[0][0]}")
        env.duc.clear(s)
    epochs = {(arm + k) & 0xFFFF: pulse + (2 + k) * period for k in range(3)}
    sends = []
    for plan in plans:
        sends += schedule(plan, build_messages(plan, [arm, (arm + 1) & 0xFFFF], rng, period, first_seq=70), epochs,
                          rng)
    cocotb.start_soon(env.send_at(sends))
    await env.wait_radio(epochs[(arm + 2) & 0xFFFF] + max(p.cfg.ta for p in plans) + D_ALIGN + 200)

    spans = {plan.stream: (plan.cfg, env.streams[plan.stream][1], None) for plan in plans}
    model = span_model(env, spans, env.coefs, env.mac_monitor.arrivals[cut:], env.radio_cycle())
    faults += model.warnings
    log_model(model)
    faults += await played_faults(env, model, [plan.stream for plan in plans], 2, base=before)
    faults += await port_faults(env, model, "after the stops", base=ports_before)
    faults += await drained_faults(env)
    peak = await env.read(regs.HIGH_WATER)
    if not 0 < peak < regs.NUM_CELLS:
        faults.append(f"HIGH_WATER {peak} for the four new streams")
    report(env, faults)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_period_change(dut):
    """Two streams play, stop, FRAME_PERIOD is shortened for the pulses that follow, and both play bit-exact
    again on the new period."""
    env, first, faults = await bring_up(dut, P)
    rng = random.Random(64)
    arm = await env.frame_now() + 2
    epochs = {f: first + f * P for f in range(arm + 4)}
    await env.set_coefficients(1, design_taps(5, 4, 40))
    await env.set_coefficients(6, design_taps(3, 1, 36))
    plans = [
        StreamPlan(0, StreamConfig(rate=0, packing=PACK_BFP12, L=5, M=4, coef_set=1, K=2, early=EARLY, late=LATE,
                                   ta=400, arm=arm), 0, 0x0600, 0, 240),
        StreamPlan(7, StreamConfig(rate=2, packing=PACK_16, L=3, M=1, coef_set=6, K=0, early=EARLY, late=LATE,
                                   ta=1000, arm=arm), 1, 0x0607, 1, 120),
    ]
    for plan in plans:
        await program_stream(env, plan)
    sends = []
    for plan in plans:
        sends += schedule(plan, build_messages(plan, [arm, arm + 1], rng, P), epochs, rng)
    cocotb.start_soon(env.send_at(sends))

    # both stop once their two frames have played
    await env.wait_radio(epochs[arm + 2] + max(p.cfg.ta for p in plans) + D_ALIGN + 200)
    for plan in plans:
        await env.stop(plan.stream)
    if not await wait_stopped(env, 0x81):
        faults.append("streams 0 and 7 did not stop within 20 us")
    spans = {s: (cfg, enable, env.stops[s]) for s, (cfg, enable) in env.streams.items()}
    before = span_model(env, spans, env.coefs, env.mac_monitor.arrivals, env.radio_cycle())
    faults += before.warnings
    for plan in plans:
        faults += prefix_faults(env, before, plan.stream, 3, env.stops[plan.stream])
    counts = {plan.stream: await env.stream_counters(plan.stream) for plan in plans}
    ports = [await env.port_counters(port) for port in range(2)]
    cut = len(env.mac_monitor.arrivals)

    # the new period applies at the next pulse, which is also the last one on the old cadence
    change = env.timing.next_pulse(env.radio_cycle() + 2000)
    await env.set_period(PERIOD_SHORT)
    env.timing.schedule([change], then_every=PERIOD_SHORT)
    for _ in range(100):
        if await env.read(regs.STATUS) & 2 == 0:
            break
    else:
        faults.append("STATUS.UPDATE still set 100 reads after the FRAME_PERIOD write")
    now, pulse, found = await frame_now_faults(env, "at the first pulse of the new period")
    faults += found
    if pulse != change:
        faults.append(f"FRAME_NOW read after the pulse at cycle {pulse}, expected the one at {change}")

    # the same streams on a new arm frame
    env.streams.clear()
    env.stops.clear()
    arm = (now + 2) & 0xFFFF
    plans = [StreamPlan(p.stream, StreamConfig(**{**p.cfg.__dict__, "arm": arm}), p.port, p.eaxc_id, p.entry, p.size)
             for p in plans]
    for plan in plans:
        env.duc.clear(plan.stream)
        await env.configure(plan.stream, plan.cfg)
        await env.enable(plan.stream, plan.cfg)
    epochs = {(arm + k) & 0xFFFF: pulse + (2 + k) * PERIOD_SHORT for k in range(3)}
    sends = []
    for plan in plans:
        messages = build_messages(plan, [arm, (arm + 1) & 0xFFFF], rng, PERIOD_SHORT, first_seq=60)
        sends += schedule(plan, messages, epochs, rng)
    cocotb.start_soon(env.send_at(sends))
    await env.wait_radio(epochs[(arm + 2) & 0xFFFF] + max(p.cfg.ta for p in plans) + D_ALIGN + 200)

    spans = {plan.stream: (plan.cfg, env.streams[plan.stream][1], None) for plan in plans}
    after = span_model(env, spans, env.coefs, env.mac_monitor.arrivals[cut:], env.radio_cycle(),
                        load=(now, change), since=change)
    faults += after.warnings
    log_model(after)
    faults += await played_faults(env, after, [plan.stream for plan in plans], 2, base=counts)
    faults += await port_faults(env, after, "on the new period", base=ports)
    faults += await drained_faults(env)
    irq = await env.read(regs.IRQ_STATUS)
    if irq & (regs.IRQ_ALIGN_ERROR | regs.IRQ_LAST_GUARD | regs.IRQ_ARM_MISSED):
        faults.append(f"IRQ_STATUS {irq:#x} across the period change")
    env.write_pcap("period_change.pcap")
    report(env, faults)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_stop_before_arm(dut):
    """Streams stopped with their first frames stored, one before its arm pulse and one between the pulse and
    its first strobe, then enabled again, while a third plays on."""
    env, first, faults = await bring_up(dut, P)
    rng = random.Random(65)
    arm = await env.frame_now() + 3
    epochs = {f: first + f * P for f in range(arm + 8)}
    await env.set_coefficients(0, design_taps(4, 5, 40))
    await env.set_coefficients(3, design_taps(3, 2, 48))
    await env.set_coefficients(5, design_taps(1, 1, 8))
    plans = {
        2: StreamPlan(2, StreamConfig(rate=0, packing=PACK_16, L=4, M=5, coef_set=0, K=2, early=EARLY, late=LATE,
                                      ta=300, arm=arm), 0, 0x0802, 0, 240),
        4: StreamPlan(4, StreamConfig(rate=0, packing=PACK_BFP9, L=3, M=2, coef_set=3, K=4, early=EARLY, late=LATE,
                                      ta=500, arm=arm), 1, 0x0804, 1, 240),
        5: StreamPlan(5, StreamConfig(rate=1, packing=PACK_BFP12, L=1, M=1, coef_set=5, K=0, early=EARLY, late=LATE,
                                      ta=100, arm=arm), 0, 0x0805, 2, 240),
    }
    for plan in plans.values():
        await program_stream(env, plan)
    first_coefs = dict(env.coefs)
    stops = {2: epochs[arm] - 2000, 4: epochs[arm] + 12}

    # Nothing of a stopped stream ends near its stop, where the class may go either way. Stream 2 gets
    # nothing more after its stop, so its two spans keep apart.
    sends = []
    for plan in plans.values():
        frames = range(arm, arm + (5 if plan.stream == 5 else 3))
        for item in schedule(plan, build_messages(plan, frames, rng, P), epochs, rng):
            stop = stops.get(plan.stream)
            if stop is None or item[0] < stop - 600 or (plan.stream == 4 and item[0] > stop + 300):
                sends.append(item)
    cocotb.start_soon(env.send_at(sends))

    for stream in sorted(stops, key=stops.get):
        await env.wait_radio(stops[stream])
        await env.stop(stream)
    if not await wait_stopped(env, 0x14):
        faults.append("streams 2 and 4 did not stop within 20 us")
    restart_from = env.radio_cycle()

    # stream 2 again from a later frame
    now = await env.frame_now()
    again = StreamPlan(2, StreamConfig(**{**plans[2].cfg.__dict__, "arm": now + 2}), 0, 0x0802, 0, 240)
    cut = len(env.mac_monitor.arrivals)
    first_span = env.streams[2]
    await env.configure(2, again.cfg)
    await env.enable(2, again.cfg)
    later = {f: epochs[f] for f in (now + 2, now + 3)}
    cocotb.start_soon(env.send_at(schedule(again, build_messages(again, [now + 2, now + 3], rng, P, first_seq=90),
                                           later, rng)))
    await env.wait_radio(epochs[arm + 5] + D_ALIGN + 400)

    # stream 5 throughout and stream 4 never, each against the whole run
    arrivals = env.mac_monitor.arrivals
    whole = span_model(env, {5: (plans[5].cfg, env.streams[5][1], None),
                             4: (plans[4].cfg, env.streams[4][1], env.stops[4])}, first_coefs, arrivals,
                       env.radio_cycle())
    faults += whole.warnings
    log_model(whole)
    faults += check_strobes(env, whole, 5, 5)[0]
    if env.duc.samples[4]:
        faults.append(f"stream 4 strobed {len(env.duc.samples[4])} times, stopped {stops[4] - epochs[arm]} cycles "
                      "after its arm pulse")
    if any(s[0] < restart_from for s in env.duc.samples[2]):
        faults.append("stream 2 strobed before its second enable")

    # stream 2's second span
    first2 = span_model(env, {2: (plans[2].cfg, first_span[1], env.stops[2])}, first_coefs, arrivals[:cut],
                        env.radio_cycle())
    second = span_model(env, {2: (again.cfg, env.streams[2][1], None)}, env.coefs, arrivals[cut:],
                        env.radio_cycle())
    faults += first2.warnings + second.warnings
    log_model(first2)
    faults += check_strobes(env, second, 2, 2)[0]

    # counters, with the discards by a stop between deciding at the gates and as late as the design may
    read = {}
    for stream in (4, 5):
        values, start, end = await read_stream_counters(env, stream)
        faults += counter_faults(whole, stream, values, start, end, skip=(7, 8) if stream == 4 else (7,))
        read[stream] = values[8]
    values, start, end = await read_stream_counters(env, 2)
    delta = [v - c for v, c in zip(values, first2.stream_counters(2))]
    faults += counter_faults(second, 2, delta, start, end, skip=(7, 8))
    read[2] = values[8] - second.stream_counters(2)[8]
    for stream, model in ((4, whole), (2, first2)):
        least = len(model.streams[stream].discarded)
        most = len(model._play(model.until, lagging=True)[stream].discarded)
        cocotb.log.info(f"stream {stream}: {read[stream]} messages discarded by the stop ({least} to {most})")
        if not least <= read[stream] <= most:
            faults.append(f"stream {stream}: {read[stream]} messages discarded by the stop, expected {least} to {most}")

    faults += await drained_faults(env)
    env.write_pcap("stop_before_arm.pcap")
    report(env, faults)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_radio_reset_pending_load(dut):
    """A radio reset after a new period and a frame number load have crossed but before a pulse takes them:
    the load is lost, the new period holds, and a stream plays bit-exact on it."""
    env, first, faults = await bring_up(dut, P)
    rng = random.Random(66)
    await env.wait_radio(first + P // 2)
    for addr, value in ((regs.FRAME_PERIOD, PERIOD_SHORT), (regs.FRAME_LOAD, 0x1000)):
        await env.write(addr, value)
        for _ in range(100):
            if await env.read(regs.STATUS) & 2 == 0:
                break
        else:
            faults.append(f"STATUS.UPDATE still set 100 reads after writing {addr:#06x}")
    env.period = PERIOD_SHORT

    # radio reset well before the next pulse; the pulses stop with it
    env.timing.stop()
    await env.reset_radio(12)
    for _ in range(200):
        if await env.read(regs.STATUS) == 0:
            break
        await Timer(100, "ns")
    else:
        faults.append(f"STATUS {await env.read(regs.STATUS):#x} 20 us after the radio reset")
    irq = await env.read(regs.IRQ_STATUS)
    if irq != regs.IRQ_RADIO_RESET:
        faults.append(f"IRQ_STATUS {irq:#x} after the radio reset, expected RADIO_RESET alone")
    await env.write(regs.IRQ_STATUS, irq)

    # new pulses on the new period; the lost load leaves the first one frame 0
    restart = await env.start_pulses(lead_cycles=400)
    now, pulse, found = await frame_now_faults(env, "after the radio reset with a load pending", since=restart)
    faults += found
    await env.set_coefficients(2, design_taps(5, 4, 40))
    arm = now + 2
    plan = StreamPlan(3, StreamConfig(rate=0, packing=PACK_BFP12, L=5, M=4, coef_set=2, K=3, early=EARLY, late=LATE,
                                      ta=600, arm=arm), 1, 0x0903, 3, 240)
    await program_stream(env, plan)
    epochs = {arm + k: pulse + (2 + k) * PERIOD_SHORT for k in range(3)}
    cocotb.start_soon(env.send_at(schedule(plan, build_messages(plan, [arm, arm + 1], rng, PERIOD_SHORT), epochs,
                                           rng)))
    await env.wait_radio(epochs[arm + 2] + plan.cfg.ta + D_ALIGN + 200)

    spans = {3: (plan.cfg, env.streams[3][1], None)}
    model = span_model(env, spans, env.coefs, env.mac_monitor.arrivals, env.radio_cycle(), since=restart)
    faults += model.warnings
    log_model(model)
    faults += await played_faults(env, model, [3], 2)
    faults += await port_faults(env, model, "on the new period")
    irq = await env.read(regs.IRQ_STATUS)
    if irq & (regs.IRQ_ALIGN_ERROR | regs.IRQ_LAST_GUARD | regs.IRQ_ARM_MISSED):
        faults.append(f"IRQ_STATUS {irq:#x} on the new period")
    report(env, faults)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_overlapping_resets(dut):
    """A packet reset inside a radio reset in mid-traffic: BUSY while the radio side is held, no interrupt, and
    two streams set up again play bit-exact."""
    env, first, faults = await bring_up(dut, P)
    rng = random.Random(67)
    arm = await env.frame_now() + 2
    epochs = {f: first + f * P for f in range(arm + 4)}
    await env.set_coefficients(4, design_taps(2, 3, 30))
    plans = [
        StreamPlan(1, StreamConfig(rate=1, packing=PACK_16, L=2, M=3, coef_set=4, K=1, early=EARLY, late=LATE,
                                   ta=250, arm=arm), 0, 0x0A01, 2, 240),
        StreamPlan(6, StreamConfig(rate=0, packing=PACK_BFP9, L=2, M=3, coef_set=4, K=0, early=EARLY, late=LATE,
                                   ta=800, arm=arm), 1, 0x0A06, 5, 240),
    ]
    for plan in plans:
        await program_stream(env, plan)
    sends = []
    for plan in plans:
        sends += schedule(plan, build_messages(plan, [arm, arm + 1, arm + 2], rng, P), epochs, rng)
    sender = cocotb.start_soon(env.send_at(sends))

    # radio reset in frame arm + 1, a packet reset inside it, the packet side released first
    await env.wait_radio(epochs[arm + 1] + P // 3)
    env.timing.stop()
    dut.rst_radio_ni.value = 0
    await env.clocks(20, radio=True)
    dut.rst_pkt_ni.value = 0
    sender.cancel()
    for mac in env.macs:
        mac.clear()
    await env.clocks(12)
    await env.drain(extra_cycles=4)
    await Timer(PKT_PERIOD_PS // 4, "ps")
    dut.rst_pkt_ni.value = 1
    cut = len(env.mac_monitor.arrivals)
    await env.clocks(READY_EDGES + 100)
    status = await env.read(regs.STATUS)
    if status & 1 == 0:
        faults.append(f"STATUS {status:#x} while the radio side is still in reset, expected BUSY")

    # a stream that passes every other check may not be enabled while the radio side is held
    await env.set_coefficients(4, design_taps(2, 3, 30))
    held = StreamConfig(**{**plans[0].cfg.__dict__, "arm": 1})
    await env.configure(1, held)
    if not await env.try_write(regs.stream_reg(1, regs.ENABLE), 1):
        faults.append("enable of stream 1 accepted while the radio side is in reset")
        await env.write(regs.stream_reg(1, regs.ENABLE), 0)
        if not await wait_stopped(env, 1 << 1):
            faults.append("stream 1 did not stop within 20 us of clearing ENABLE with the radio side in reset")
    await env.clocks(200, radio=True)
    await Timer(RADIO_PERIOD_PS // 4, "ps")
    dut.rst_radio_ni.value = 1
    for _ in range(200):
        if await env.read(regs.STATUS) == 0:
            break
        await Timer(100, "ns")
    else:
        faults.append(f"STATUS {await env.read(regs.STATUS):#x} 20 us after both resets ended")
    for addr, value in {regs.IRQ_STATUS: 0, regs.STREAM_STOPPED: 0xFF, regs.FREE_CELLS: regs.NUM_CELLS,
                        regs.FRAME_NOW: 0xFFFF, regs.FRAME_PERIOD: regs.RESET_PERIOD}.items():
        seen = await env.read(addr)
        if seen != value:
            faults.append(f"{addr:#06x} reads {seen:#x} after both resets, expected {value:#x}")
    if int(dut.irq_o.value) != 0:
        faults.append("irq_o high after both resets")

    # set up again on new pulses
    env.eaxc.clear()
    env.coefs.clear()
    env.streams.clear()
    await env.set_period(P)
    restart = await env.start_pulses(lead_cycles=600)
    now, pulse, found = await frame_now_faults(env, "after both resets", since=restart)
    faults += found
    await env.set_coefficients(4, design_taps(2, 3, 30))
    arm = now + 2
    plans = [StreamPlan(p.stream, StreamConfig(**{**p.cfg.__dict__, "arm": arm}), p.port, p.eaxc_id, p.entry, p.size)
             for p in plans]
    for plan in plans:
        env.duc.clear(plan.stream)
        await program_stream(env, plan)
    epochs = {arm + k: pulse + (2 + k) * P for k in range(3)}
    sends = []
    for plan in plans:
        sends += schedule(plan, build_messages(plan, [arm, arm + 1], rng, P, first_seq=30), epochs, rng)
    cocotb.start_soon(env.send_at(sends))
    await env.wait_radio(epochs[arm + 2] + max(p.cfg.ta for p in plans) + D_ALIGN + 200)

    spans = {plan.stream: (plan.cfg, env.streams[plan.stream][1], None) for plan in plans}
    model = span_model(env, spans, env.coefs, env.mac_monitor.arrivals[cut:], env.radio_cycle(), since=restart)
    faults += model.warnings
    log_model(model)
    faults += await played_faults(env, model, [plan.stream for plan in plans], 2)
    faults += await port_faults(env, model, "after both resets")
    faults += await drained_faults(env)
    irq = await env.read(regs.IRQ_STATUS)
    if irq & ~regs.IRQ_SATURATION:
        faults.append(f"IRQ_STATUS {irq:#x} after both resets and a new run")
    env.write_pcap("overlapping_resets.pcap")
    report(env, faults)
