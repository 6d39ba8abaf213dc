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
from ecpri import PACK_16, RX_ACCEPTED, RX_NO_CELL  # noqa: E402
from playout import CLASS_ON_TIME, StreamConfig  # noqa: E402
from resampler import D_ALIGN  # noqa: E402
from stimulus import LATE, StreamPlan, build_messages, packet_of, program_stream  # noqa: E402
from test_top import bring_up, log_model, report  # noqa: E402

MESSAGE_SAMPLES = 369
MESSAGES_PER_FRAME = 4
P = 16 * MESSAGE_SAMPLES * MESSAGES_PER_FRAME
FRAMES = 6
EARLY_WIDE = 1_000_000
ANCHOR = 27
TA = 200
BURST_LEAD = 50_000


async def program_single_tap_streams(env, arm):
    """Eight streams at 1/1 through a single tap from coefficient set 0, each on its own eAxC entry."""
    await env.set_coefficients(0, [1 << 16])
    plans = []
    for stream in range(8):
        cfg = StreamConfig(rate=2, packing=PACK_16, L=1, M=1, coef_set=0, early=EARLY_WIDE, late=LATE, ta=TA,
                           arm=arm, gain=0x3FFFF)
        plans.append(StreamPlan(stream, cfg, stream % 2, 0x0300 + stream, stream, MESSAGE_SAMPLES))
    for plan in plans:
        await program_stream(env, plan)
    return plans

@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_exhaustion_missing_head(dut):
    """Eight streams with their head message lost run the buffer dry, and playout goes on by time."""
    env, first, faults = await bring_up(dut, P)
    rng = random.Random(23)
    arm = await env.frame_now() + 2

    # A single tap at 1/1 makes every output sample depend on one input sample, so a message lost for
    # lack of cells shows as zeros over exactly its own samples.
    plans = await program_single_tap_streams(env, arm)
    await env.write(regs.IRQ_ENABLE, regs.IRQ_NO_CELL)

    # Seq 0 is never sent. The anchor (head 0) goes first, then the higher numbers and last the lower ones,
    # so the buffer runs dry while early positions are still missing.
    frames = list(range(arm, arm + 64 // MESSAGES_PER_FRAME))
    messages = {plan.stream: build_messages(plan, frames, rng, P)[:64] for plan in plans}
    order = [ANCHOR] + list(range(ANCHOR + 1, 64)) + list(range(1, ANCHOR))
    epoch = first + arm * P
    await env.wait_radio(epoch - BURST_LEAD)
    for seq in order:
        for plan in plans:
            env.send(plan.port, packet_of(plan, messages[plan.stream][seq]))
    sent = [sum(1 for port, _, _, _ in env.sent if port == p) for p in range(2)]

    # run through the exhaustion and FRAMES frames of playout
    end = epoch + FRAMES * P + TA + D_ALIGN + 200
    irq_seen = False
    while env.radio_cycle() < end:
        await Timer(20, "us")
        irq_seen |= str(dut.irq_o.value) == "1"
    await env.drain()

    model = env.model()
    faults += model.warnings
    log_model(model)
    for plan in plans:
        classes = model.streams[plan.stream].classes
        if len(classes) != 63 or any(klass != CLASS_ON_TIME for _, klass, _ in classes):
            faults.append(f"stream {plan.stream}: the model does not class all 63 messages on time")

    # outcomes per port
    no_cell = 0
    accepted = 0
    for port in range(2):
        values = await env.port_counters(port)
        expected = model.port_counters(port)[:7]
        no_cell += values[RX_NO_CELL]
        accepted += values[RX_ACCEPTED]
        if sum(values) != sent[port]:
            faults.append(f"port {port}: outcomes {values} add up to {sum(values)}, {sent[port]} frames sent")
        if values[RX_ACCEPTED] + values[RX_NO_CELL] != expected[RX_ACCEPTED]:
            faults.append(f"port {port}: accepted {values[RX_ACCEPTED]} plus no cell {values[RX_NO_CELL]}, "
                          f"expected {expected[RX_ACCEPTED]} in all")
        others = [values[c] for c in range(7) if c not in (RX_ACCEPTED, RX_NO_CELL)]
        if others != [expected[c] for c in range(7) if c not in (RX_ACCEPTED, RX_NO_CELL)]:
            faults.append(f"port {port}: outcomes {values}, model {expected}")
        if values[RX_NO_CELL] == 0:
            faults.append(f"port {port}: no frame dropped for lack of cells")
    irq = await env.read(regs.IRQ_STATUS)
    if not irq & regs.IRQ_NO_CELL:
        faults.append(f"IRQ_STATUS {irq:#x} without NO_CELL")
    if not irq_seen:
        faults.append("irq_o never seen high with NO_CELL enabled")
    peak = await env.read(regs.HIGH_WATER)
    if peak != regs.NUM_CELLS:
        faults.append(f"HIGH_WATER {peak} after the buffer ran dry")

    # output cadence and values, each message either played whole or zero
    zeroed = 0
    played = 0
    for plan in plans:
        expected = model.outputs(plan.stream, FRAMES)
        got = env.duc.samples[plan.stream]
        if len(got) < len(expected):
            faults.append(f"stream {plan.stream}: {len(got)} strobes seen, expected at least {len(expected)}")
        for k, (want, seen) in enumerate(zip(expected, got)):
            if want.cycle != seen[0]:
                faults.append(f"stream {plan.stream} frame +{k // (P // 16)} sample {k % (P // 16)}: "
                              f"strobe at cycle {seen[0]}, expected {want.cycle}")
                break
        for seq in range(FRAMES * MESSAGES_PER_FRAME):
            span = range(seq * MESSAGE_SAMPLES, (seq + 1) * MESSAGE_SAMPLES)
            if span.stop > len(got):
                break
            wants = [(expected[k].i, expected[k].q) for k in span]
            seens = [got[k][1:] for k in span]
            if seens == wants:
                played += seq > 0
            elif all(value == (0, 0) for value in seens):
                zeroed += 1
            else:
                bad = next(k for k in span if got[k][1:] not in ((expected[k].i, expected[k].q), (0, 0)))
                faults.append(f"stream {plan.stream} seq {seq}: sample {bad} is {got[bad][1:]}, expected "
                              f"{(expected[bad].i, expected[bad].q)} or a zero message")
        if any(expected[k].i or expected[k].q for k in range(MESSAGE_SAMPLES)):
            faults.append(f"stream {plan.stream}: the model plays data where seq 0 was lost")
    cocotb.log.info(f"{no_cell} frames dropped for lack of cells, {played} messages played, {zeroed} zero")
    if zeroed > no_cell:
        faults.append(f"{zeroed} messages played as zeros, only {no_cell} frames dropped for lack of cells")
    if played == 0:
        faults.append("no message played")

    # every accepted message gets one class
    classed = 0
    for plan in plans:
        counters = await env.stream_counters(plan.stream)
        classed += sum(counters[:7])
        if counters[1:7] != [0] * 6:
            faults.append(f"stream {plan.stream}: class counters {counters[:7]}, only on time expected")
        if counters[9] or counters[11]:
            faults.append(f"stream {plan.stream}: last-guard zeros {counters[9]}, alignment errors {counters[11]}")
    if classed != accepted:
        faults.append(f"{classed} messages classed, {accepted} accepted")

    # stop and get every cell back
    for plan in plans:
        await env.stop(plan.stream)
    for _ in range(100):
        if await env.read(regs.STREAM_STOPPED) == 0xFF:
            break
        await Timer(200, "ns")
    else:
        faults.append("streams did not stop within 20 us")
    free = await env.read(regs.FREE_CELLS)
    if free != regs.NUM_CELLS:
        faults.append(f"FREE_CELLS {free} after the streams stopped")
    await env.write(regs.IRQ_STATUS, regs.IRQ_NO_CELL)
    await env.clocks(8)
    if str(dut.irq_o.value) != "0":
        faults.append("irq_o still high after NO_CELL was cleared")
    report(env, faults)
