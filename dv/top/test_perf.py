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
from ecpri import PACK_16  # noqa: E402
from frames import other_packet  # noqa: E402
from playout import CLASS_ON_TIME, StreamConfig  # noqa: E402
from resampler import design_taps  # noqa: E402
from stimulus import (EARLY, LATE, StreamPlan, air, build_messages, check_port_counters, compare_outputs,  # noqa: E402
                      packet_of, program_stream)
from test_top import bring_up, end_of_frames, log_model, report  # noqa: E402

P = 26880
MESSAGE_SAMPLES = 369
FRAMES = 3


async def fill_line(env, port, stop_cycle):
    """Keep the port busy with 1,500-byte filler frames whenever no message is queued."""
    filler = other_packet(1514, 0x88B5, port)
    mac = env.macs[port]
    while env.radio_cycle() < stop_cycle:
        if mac.queue.empty():
            env.send(port, filler)
        await env.clocks(32)


@cocotb.test(timeout_time=5000, timeout_unit="us")
async def test_line_rate(dut):
    """Both ports at line rate: eight 16-bit 122.88 Msps streams, 1,500-byte frames, 75 us of jitter."""
    env, first, faults = await bring_up(dut, P)
    rng = random.Random(2024)
    arm = await env.frame_now() + 2
    await env.set_coefficients(0, design_taps(3, 2, 48))
    plans = []
    for stream in range(8):
        cfg = StreamConfig(rate=0, packing=PACK_16, L=3, M=2, coef_set=0, K=stream, early=EARLY, late=LATE,
                           ta=200 + 50 * stream, arm=arm)
        plan = StreamPlan(stream, cfg, stream // 4, 0x0800 + stream, stream % 4, MESSAGE_SAMPLES)
        plans.append(plan)
        await program_stream(env, plan)
    await env.write(regs.HIGH_WATER, 0)

    frames = list(range(arm, arm + FRAMES))
    schedule = []
    for plan in plans:
        for message in build_messages(plan, frames, rng, P):
            assert len(bytes(packet_of(plan, message))) <= 1514
            # Queueing behind other frames on a full port only delays an
            # arrival, so the late side keeps 3 us clear and the early side
            # only the time-view guard band.
            lead = rng.randint(LATE + 1500, EARLY - 100)
            send = air(first, P, plan.cfg, message.frame, message.index) - lead
            schedule.append((send, plan.port, packet_of(plan, message), False))
    cocotb.start_soon(env.send_at(schedule))
    fill_end = first + (arm + FRAMES) * P
    for port in range(2):
        cocotb.start_soon(fill_line(env, port, fill_end))

    # both ports must carry close to the 0.65 beats per cycle of the line
    await env.wait_radio(first + arm * P)
    beats = list(env.mac_monitor.beats)
    await env.wait_radio(fill_end - 2000)
    cycles = ((fill_end - 2000 - first - arm * P) * RADIO_PERIOD_PS) / PKT_PERIOD_PS
    for port in range(2):
        load = (env.mac_monitor.beats[port] - beats[port]) / cycles
        cocotb.log.info(f"port {port}: {load:.3f} beats per packet cycle")
        if load < 0.6:
            faults.append(f"port {port} carried only {load:.3f} beats per cycle")

    await env.wait_radio(end_of_frames(first, P, plans[-1].cfg, FRAMES))
    model = env.model()
    faults += model.warnings
    for plan in plans:
        faults += compare_outputs(env, model, plan.stream, FRAMES)
    log_model(model)
    for plan in plans:
        counters = await env.stream_counters(plan.stream)
        expected = model.stream_counters(plan.stream)
        on_time = sum(1 for _, klass, _ in model.streams[plan.stream].classes if klass == CLASS_ON_TIME)
        if counters[8]:
            faults.append(f"stream {plan.stream}: {counters[8]} messages discarded at playout")
        if counters[:7] != expected[:7]:
            faults.append(f"stream {plan.stream}: class counters {counters[:7]}, expected {expected[:7]}")
        if on_time != len(model.streams[plan.stream].classes):
            faults.append(f"stream {plan.stream}: the model classes only {on_time} messages on time")
    faults += await check_port_counters(env, model)
    peak = await env.read(regs.HIGH_WATER)
    cocotb.log.info(f"peak buffer occupancy {peak} of {regs.NUM_CELLS} cells")
    free = await env.read(regs.FREE_CELLS)
    if free != regs.NUM_CELLS:
        faults.append(f"FREE_CELLS {free} after playout")
    report(env, faults)
