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
from ecpri import PACK_16, IqMessage  # noqa: E402
from frames import iq_packet, other_packet  # noqa: E402
from mac import BeatDriver  # noqa: E402
from playout import STOP_TIME, StreamConfig  # noqa: E402
from stimulus import (COUNTER_SLACK, StreamPlan, check_port_counters, counter_faults, program_stream,  # noqa: E402
                      random_samples, read_stream_counters)
from test_top import bring_up, log_model, report  # noqa: E402

# 30.72 Msps streams at 1/1, each frame cut into eight pairs of a 78-sample message (five cells) and an
# 18-sample one (two cells, 14 beats, the link RAM's worst case). Passed messages have 4 samples, which
# makes a 60-byte frame.
P = 12288
PAIRS = 8
MEDIUM = 78
SMALL = 18
TINY = 4
LATE_LIMIT = 4096
EARLY_LIMIT = 40000
TA = 300
UNKNOWN_EAXC = 0x0E00
# Pairs 2 to 5 of the last frame never arrive for streams 0 to 3. The streams are stopped once the output
# has passed the last data before them and before the gate of the first data after them, so whatever the
# decision time, only messages that were never decided are discarded by the stop. Streams 4 to 7 get
# those pairs and are stopped in the middle of a message.
GAP_PAIRS = (2, 6)
GAP_STREAMS = range(4)
STOP_DELAY = 2 * P + 96 * GAP_PAIRS[0] * 16 + TA + 600
# cycles after the arm epoch
SETTLED = 22300
STROBE_FALL = 8


def stream_messages(plan, rng, frames):
    """(kind, message) in sequence order. Two messages land inside a 78-sample one and are passed at
    playout. One 78-sample message, and on some streams four pairs where the streams are stopped, are only
    ever sent as drops."""
    out = []
    seq = 0

    def message(frame, index, count):
        nonlocal seq
        samples, _ = random_samples(rng, PACK_16, count, plan.amplitude)
        made = IqMessage(plan.eaxc_id, seq & 0xFF, frame & 0xFFFF, index, count, PACK_16, samples)
        seq += 1
        return made

    arm = frames[0]
    for frame in frames:
        for pair in range(PAIRS):
            base = 96 * pair
            gap = plan.stream in GAP_STREAMS and frame == arm + 2 and GAP_PAIRS[0] <= pair < GAP_PAIRS[1]
            lost = gap or (frame == arm + 1 and pair == 5)
            out.append(("lost" if lost else "data", message(frame, base, MEDIUM)))
            if (frame, pair) in ((arm + 1, 3), (arm + 2, 1)):
                out.append(("passed", message(frame, base + 40, TINY)))
            out.append(("lost" if gap else "data", message(frame, base + MEDIUM, SMALL)))
    return out


def tiny_drop(plan, message, kind):
    """A 60-byte frame with the header of `message` that the parser drops, and its FCS verdict."""
    fields = dict(message.__dict__, count=TINY, samples=message.samples[:TINY])
    message = IqMessage(**fields)
    if kind == 0:
        return bytes(iq_packet(message)), True
    if kind == 1:
        return bytes(other_packet(60, 0x88F7, message.seq)), False
    if kind == 2:
        fields["pc_id"] = UNKNOWN_EAXC + plan.stream
    elif kind == 3:
        fields["e_bit"] = 0
    else:
        fields["revision"] = 2
    return bytes(iq_packet(IqMessage(**fields))), False


def cells_drop(plan, message, turn):
    """A copy of a multi-cell message dropped for a bad FCS or an unknown eAxC, by turns."""
    if turn % 2 == 0:
        return bytes(iq_packet(message)), True
    return bytes(iq_packet(IqMessage(**{**message.__dict__, "pc_id": UNKNOWN_EAXC + plan.stream}))), False


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_back_to_back(dut):
    """Both ports at one beat per cycle with minimum-size and multi-cell frames, accepted and dropped by turns,
    while eight streams release, discard and finally stop with stored messages."""
    env, first, faults = await bring_up(dut, P)
    rng = random.Random(41)
    arm = await env.frame_now() + 2
    await env.set_coefficients(0, [1 << 16])
    plans = []
    for stream in range(8):
        cfg = StreamConfig(rate=2, packing=PACK_16, L=1, M=1, coef_set=0, early=EARLY_LIMIT, late=LATE_LIMIT, ta=TA,
                           arm=arm, gain=0x3FFFF)
        plans.append(StreamPlan(stream, cfg, stream % 2, 0x0500 + stream, stream // 2, MEDIUM))
    for plan in plans:
        await program_stream(env, plan)
    await env.write(regs.HIGH_WATER, 0)
    drivers = [BeatDriver(dut, port, dut.clk_pkt_i) for port in range(2)]
    driven = [[], []]

    def drive(port, data, bad_fcs=False):
        drivers[port].send(data, bad_fcs)
        driven[port].append(data)

    messages = {plan.stream: stream_messages(plan, rng, [arm, arm + 1, arm + 2]) for plan in plans}
    epoch = first + arm * P

    # frame arm of every stream, back to back, well inside the window, then 300 minimum-size frames that
    # the parser drops for every cause in turn and 300 two-cell frames dropped
    await env.wait_radio(epoch - 20000)
    for port in range(2):
        for index in range(len(messages[port])):
            for plan in plans[port::2]:
                kind, message = messages[plan.stream][index]
                if message.frame == arm:
                    drive(port, bytes(iq_packet(message)))
        for turn in range(300):
            drive(port, *tiny_drop(plans[port], messages[port][1][1], turn % 5))
        for turn in range(300):
            drive(port, *cells_drop(plans[port], messages[port][1][1], turn))

    # frames arm + 1 and arm + 2 while playout runs, each accepted frame followed by a minimum-size drop and
    # a dropped copy, and one copy of each window class that returns the cells at once
    await env.wait_radio(epoch + P // 2)
    turns = [0, 0]
    for index in range(len(messages[0])):
        for port in range(2):
            for plan in plans[port::2]:
                kind, message = messages[plan.stream][index]
                if message.frame == arm:
                    continue
                if kind == "lost":
                    drive(port, bytes(iq_packet(message)), True)
                else:
                    drive(port, bytes(iq_packet(message)))
                drive(port, *tiny_drop(plan, message, turns[port] % 5))
                if message.count > TINY:
                    drive(port, *cells_drop(plan, message, turns[port]))
                turns[port] += 1
                extra = _window_drop(plan, messages[plan.stream], index, arm)
                if extra is not None:
                    drive(port, extra)

    # Here every position up to the end of the lost 78-sample message must be decided, and the passed
    # message of the last frame cannot be decided yet, so every counter has one value.
    await env.wait_radio(epoch + SETTLED)
    settled = {plan.stream: await read_stream_counters(env, plan.stream) for plan in plans}

    # stop every stream in the gap while minimum-size and multi-cell drops go on
    stop_at = epoch + STOP_DELAY
    await env.wait_radio(stop_at - 600)
    for port in range(2):
        medium, small = messages[port][2][1], messages[port][3][1]
        for turn in range(240):
            if turn % 3 == 2:
                data, bad = cells_drop(plans[port], medium if turn % 2 else small, turn // 2)
            else:
                data, bad = tiny_drop(plans[port], small, turn % 5)
            drive(port, data, bad)
            # well after the stops, a message of each stopped stream is classed disabled
            if turn == 180:
                for plan in plans[port::2]:
                    drive(port, bytes(iq_packet(messages[plan.stream][-1][1])))
    await env.wait_radio(stop_at)
    for plan in plans:
        await env.stop(plan.stream)
    stopped_at = None
    for _ in range(200):
        if await env.read(regs.STREAM_STOPPED) == 0xFF:
            stopped_at = env.radio_cycle()
            break
        await Timer(100, "ns")
    if stopped_at is None:
        faults.append("streams not stopped within 20 us")
    while any(driver.busy for driver in drivers):
        await env.clocks(64)
    await env.clocks(2000)
    await env.wait_radio(max(env.stops.values()) + STOP_TIME + COUNTER_SLACK)

    final = {plan.stream: await read_stream_counters(env, plan.stream) for plan in plans}
    model = env.model()
    faults += model.warnings
    log_model(model)

    # every frame seen once, with exactly its outcome
    for port in range(2):
        seen = [a.data for a in env.mac_monitor.arrivals if a.port == port]
        if seen != driven[port]:
            faults.append(f"port {port}: monitor saw {len(seen)} frames, {len(driven[port])} driven")
    faults += await check_port_counters(env, model)
    for port in range(2):
        values = await env.port_counters(port)
        if sum(values) != len(driven[port]):
            faults.append(f"port {port}: outcomes {values} add up to {sum(values)}, {len(driven[port])} frames")
    cocotb.log.info(f"frames driven back to back: {len(driven[0])} on port 0, {len(driven[1])} on port 1")

    # Every strobe is the model's sample on the model's cycle until the strobe falls, at most STROBE_FALL
    # cycles after the write that stops the stream. One cycle more covers the edge in which the write
    # completes.
    for plan in plans:
        done = env.stops[plan.stream]
        got = env.duc.samples[plan.stream]
        last = max([s[0] for s in got] + [done])
        expected = [(s.cycle, s.i, s.q) for s in model.outputs(plan.stream, 3) if s.cycle <= last]
        if got != expected:
            differ = next((k for k, (a, b) in enumerate(zip(got, expected)) if a != b), min(len(got), len(expected)))
            faults.append(f"stream {plan.stream}: {len(got)} strobes, expected {len(expected)} up to cycle {last}; "
                          f"first difference at {differ}: seen {got[differ:differ + 1]}, "
                          f"expected {expected[differ:differ + 1]}")
        if last > done + STROBE_FALL + 1:
            after = [s for s in got if s[0] > done]
            faults.append(f"stream {plan.stream}: stop write done at cycle {done}, {len(after)} strobes after it, "
                          f"the last at {last}")
        cocotb.log.info(f"stream {plan.stream}: {len(got)} strobes compared, the last {last - done} cycles after "
                        "the stop write")

    # every counter of every stream, exactly where both playout extremes agree
    for plan in plans:
        values, start, end = settled[plan.stream]
        faults += counter_faults(model, plan.stream, values, start, end)
    for plan in plans:
        values, start, end = final[plan.stream]
        low = model.stream_counter_bounds(plan.stream, start - COUNTER_SLACK)[0]
        high = model.stream_counter_bounds(plan.stream, end)[1]
        for c, value in enumerate(values):
            if not low[c] <= value <= high[c]:
                faults.append(f"stream {plan.stream} counter {c}: read {value}, expected "
                              f"{low[c] if low[c] == high[c] else f'{low[c]} to {high[c]}'}")
        cocotb.log.info(f"stream {plan.stream}: counters {values}, model from {low} to {high}")

    # cells back, nothing raised
    free = await env.read(regs.FREE_CELLS)
    if free != regs.NUM_CELLS:
        faults.append(f"FREE_CELLS {free} after every stream stopped and the ports went quiet")
    peak = await env.read(regs.HIGH_WATER)
    cocotb.log.info(f"peak buffer occupancy {peak} cells")
    if not 0 < peak < regs.NUM_CELLS:
        faults.append(f"HIGH_WATER {peak}")
    irq = await env.read(regs.IRQ_STATUS)
    if irq:
        faults.append(f"IRQ_STATUS {irq:#x}")
    report(env, faults)


def _window_drop(plan, messages, index, arm):
    """After the stream's first few messages of the burst, one copy of each class that the window drops."""
    kind, message = messages[index]
    first = next(k for k, (_, m) in enumerate(messages) if m.frame != arm)
    step = index - first
    fields = dict(message.__dict__)
    if step == 1:
        return bytes(iq_packet(messages[first][1]))
    if step == 2:
        fields.update(seq=(message.seq + 180) & 0xFF, frame=(arm + 5) & 0xFFFF, index=0)
    elif step == 3:
        return bytes(iq_packet(messages[0][1]))
    elif step == 4:
        late_part = messages[-1][1]
        fields = dict(late_part.__dict__)
        fields.update(seq=(late_part.seq + 100) & 0xFF)
    elif step == 5:
        fields.update(seq=(message.seq + 150) & 0xFF, index=P // 16 - 8, count=12,
                      samples=message.samples[:4] * 3)
    else:
        return None
    return bytes(iq_packet(IqMessage(**fields)))
