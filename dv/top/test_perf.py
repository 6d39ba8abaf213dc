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

import regs  # noqa: E402
from env import PKT_PERIOD_PS, RADIO_PERIOD_PS  # noqa: E402
from ecpri import PACK_16, RX_ACCEPTED, parse_frame  # noqa: E402
from frames import other_packet  # noqa: E402
from mac import GAP_BYTES, LINE_RATE, PREAMBLE_BYTES  # noqa: E402
from playout import CLASS_ON_TIME, StreamConfig  # noqa: E402
from resampler import design_taps  # noqa: E402
from stimulus import (COUNTER_SLACK, EARLY, LATE, US, StreamPlan, air, build_messages,  # noqa: E402
                      check_port_counters, compare_outputs, counter_faults, packet_of, program_stream,
                      read_stream_counters)
from test_top import bring_up, end_of_frames, log_model, report  # noqa: E402

MESSAGE_SAMPLES = 369
MESSAGES_PER_FRAME = 18
# every message carries 369 samples, so every frame is 1,514 bytes with a 1,500-byte payload
P = 4 * MESSAGE_SAMPLES * MESSAGES_PER_FRAME
FRAMES = 3
JITTER = round(75 * US)

# Receive window of the test's streams. Queueing behind other frames on a full port only delays an
# arrival, so the late limit is moved down by the queueing the port may add. Both sides keep a guard
# band for the packet side's time view.
QUEUE_ALLOWANCE = 3072
GUARD = 128
WINDOW_EARLY = EARLY + GUARD
WINDOW_LATE = LATE - QUEUE_ALLOWANCE - GUARD


def frame_cycles(length):
    """Radio cycles a frame of `length` bytes takes on the line, preamble and gap included."""
    return (length + PREAMBLE_BYTES + GAP_BYTES) * 8 / LINE_RATE * 1e12 / RADIO_PERIOD_PS


async def fill_line(env, port, stop_cycle):
    """Keep the port busy with 1,500-byte filler frames whenever no message is queued."""
    filler = other_packet(1514, 0x88B5, port)
    mac = env.macs[port]
    while env.radio_cycle() < stop_cycle:
        if mac.queue.empty():
            env.send(port, filler)
        await env.clocks(32)


def spread_leads(rng, count):
    """Leads spread uniformly over exactly JITTER cycles from LATE, both ends included, in random order."""
    leads = [LATE + round(JITTER * k / (count - 1)) for k in range(count)]
    rng.shuffle(leads)
    return leads


@cocotb.test(timeout_time=5000, timeout_unit="us")
async def test_line_rate(dut):
    """Both ports at line rate: eight 16-bit 122.88 Msps streams, 1,500-byte frames, 75 us of jitter."""
    env, first, faults = await bring_up(dut, P)
    rng = random.Random(2024)
    arm = await env.frame_now() + 2
    await env.set_coefficients(0, design_taps(3, 2, 48))
    plans = []
    for stream in range(8):
        cfg = StreamConfig(rate=0, packing=PACK_16, L=3, M=2, coef_set=0, K=stream, early=WINDOW_EARLY,
                           late=WINDOW_LATE, ta=200 + 50 * stream, arm=arm)
        plan = StreamPlan(stream, cfg, stream // 4, 0x0800 + stream, stream % 4, MESSAGE_SAMPLES)
        plans.append(plan)
        await program_stream(env, plan)
    await env.write(regs.IRQ_ENABLE, 0x3F)
    await env.write(regs.HIGH_WATER, 0)
    cocotb.log.info(f"receive window {WINDOW_LATE} to {WINDOW_EARLY} cycles ({WINDOW_LATE / US:.2f} to "
                    f"{WINDOW_EARLY / US:.2f} us), queueing allowance {QUEUE_ALLOWANCE / US:.2f} us")

    frames = list(range(arm, arm + FRAMES))
    schedule = []
    sends = {}
    messages = {plan.stream: build_messages(plan, frames, rng, P) for plan in plans}
    leads = spread_leads(rng, sum(len(m) for m in messages.values()))
    for plan in plans:
        for message in messages[plan.stream]:
            packet = packet_of(plan, message)
            assert len(bytes(packet)) == 1514
            send = air(first, P, plan.cfg, message.frame, message.index) - leads.pop()
            schedule.append((send, plan.port, packet, False))
            sends[bytes(packet)] = (send, plan)
    cocotb.start_soon(env.send_at(schedule))
    fill_end = first + (arm + FRAMES) * P
    for port in range(2):
        cocotb.start_soon(fill_line(env, port, fill_end))

    # both ports must carry close to the 0.65 beats per cycle of the line
    await env.wait_radio(first + arm * P)
    beats = list(env.mac_monitor.beats)
    # the last frame carries only zero fill behind its messages, so the class counters are final here
    # and counters 7 and 8 must still be 0
    await env.wait_radio(first + (arm + FRAMES - 1) * P + P // 2)
    settled = {plan.stream: await read_stream_counters(env, plan.stream) for plan in plans}
    await env.wait_radio(fill_end - 2000)
    cycles = ((fill_end - 2000 - first - arm * P) * RADIO_PERIOD_PS) / PKT_PERIOD_PS
    for port in range(2):
        load = (env.mac_monitor.beats[port] - beats[port]) / cycles
        cocotb.log.info(f"port {port}: {load:.3f} beats per packet cycle")
        if load < 0.6:
            faults.append(f"port {port} carried only {load:.3f} beats per cycle")

    await env.wait_radio(end_of_frames(first, P, plans[-1].cfg, FRAMES))
    final = {plan.stream: await read_stream_counters(env, plan.stream) for plan in plans}
    model = env.model()
    faults += model.warnings
    for plan in plans:
        faults += compare_outputs(env, model, plan.stream, FRAMES)
    log_model(model)

    # jitter and queueing as the ports saw them
    arrival_leads = []
    waits = []
    for arrival in env.mac_monitor.arrivals:
        if arrival.data not in sends:
            continue
        send, plan = sends[arrival.data]
        parsed = parse_frame(arrival.data, arrival.bad_fcs, [(True, plan.eaxc_id, plan.stream)] + [(False, 0, 0)] * 15,
                             {plan.stream: PACK_16})
        if parsed.outcome != RX_ACCEPTED:
            faults.append(f"stream {plan.stream} seq {parsed.seq}: parser outcome {parsed.outcome} in the model")
            continue
        arrival_leads.append(air(first, P, plan.cfg, parsed.frame, parsed.index) - arrival.time)
        waits.append(arrival.time - send - frame_cycles(len(arrival.data)))
    sent_messages = len(sends)
    if len(arrival_leads) != sent_messages:
        faults.append(f"{len(arrival_leads)} of {sent_messages} messages seen at the ports")
    if arrival_leads:
        span = max(arrival_leads) - min(arrival_leads)
        cocotb.log.info(f"arrival leads {min(arrival_leads)} to {max(arrival_leads)} cycles, jitter span {span} "
                        f"cycles ({span / US:.2f} us) over {len(arrival_leads)} messages")
        cocotb.log.info(f"port queueing delay at most {max(waits):.0f} cycles ({max(waits) / US:.2f} us)")
        if span < JITTER:
            faults.append(f"arrival jitter span {span} cycles, below the required {JITTER}")
        if max(waits) > QUEUE_ALLOWANCE:
            faults.append(f"port queueing delay {max(waits):.0f} cycles exceeds the allowance {QUEUE_ALLOWANCE}")

    # every message is on time, none is discarded
    discarded = 0
    for plan in plans:
        state = model.streams[plan.stream]
        on_time = sum(1 for _, klass, _ in state.classes if klass == CLASS_ON_TIME)
        if on_time != len(messages[plan.stream]):
            faults.append(f"stream {plan.stream}: the model classes {on_time} of {len(messages[plan.stream])} "
                          "messages on time")
        if state.discarded:
            faults.append(f"stream {plan.stream}: the model discards {len(state.discarded)} messages")
        values, start, end = settled[plan.stream]
        faults += counter_faults(model, plan.stream, values, start, end)
        counters, start, end = final[plan.stream]
        discarded += counters[8]
        low = model.stream_counter_bounds(plan.stream, start - COUNTER_SLACK)[0]
        high = model.stream_counter_bounds(plan.stream, end)[1]
        for c, value in enumerate(counters):
            if not low[c] <= value <= high[c]:
                faults.append(f"stream {plan.stream} counter {c}: read {value} at the end, expected "
                              f"{low[c] if low[c] == high[c] else f'{low[c]} to {high[c]}'}")
    cocotb.log.info(f"on-time messages discarded at playout: {discarded}")
    if discarded:
        faults.append(f"{discarded} on-time messages discarded")
    faults += await check_port_counters(env, model)

    peak = await env.read(regs.HIGH_WATER)
    cocotb.log.info(f"peak buffer occupancy {peak} of {regs.NUM_CELLS} cells ({peak * 64 / 1024:.0f} KB)")
    if not 0 < peak < regs.NUM_CELLS:
        faults.append(f"HIGH_WATER {peak}")
    irq = await env.read(regs.IRQ_STATUS)
    if irq or str(dut.irq_o.value) != "0":
        faults.append(f"IRQ_STATUS {irq:#x}, irq_o {dut.irq_o.value}")
    free = await env.read(regs.FREE_CELLS)
    if free != regs.NUM_CELLS:
        faults.append(f"FREE_CELLS {free} after playout")
    report(env, faults)
