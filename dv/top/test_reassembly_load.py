import dataclasses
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
from ecpri import PACK_16, RX_NO_CELL, IqMessage  # noqa: E402
from env import RADIO_PERIOD_PS  # noqa: E402
from frames import fragment_packet, iq_packet  # noqa: E402
from mac import GAP_BYTES, LINE_RATE, PREAMBLE_BYTES  # noqa: E402
from playout import CLASS_DELAY, CLASS_ON_TIME, GAIN_UNITY  # noqa: E402
from resampler import design_taps  # noqa: E402
from stimulus import air, program_stream, random_samples  # noqa: E402
from test_ecc import LEAD, P, TAP  # noqa: E402
from test_reassembly import (SPACING, check_short_fragments, end_checks, fragment_schedule,  # noqa: E402
                             fragments_of, make_plans, played, sample_split, setup, sized_messages)
from test_top import bring_up, report  # noqa: E402

TABLE_ENTRIES = 16


def on_time_faults(model, streams, expected):
    """Every arrival of the streams the model classes must be on time, `expected` of them in all."""
    faults = []
    classes = [klass for s in streams for _, klass, _ in model.streams[s].classes]
    late = [klass for klass in classes if klass != CLASS_ON_TIME]
    if late or len(classes) != expected:
        faults.append(f"model classes {len(classes) - len(late)} of {len(classes)} arrivals on time, the test was "
                      f"built for {expected} on time")
    return faults


def count_faults(model, expected):
    """Reassembly counters of the model against what the test was built for, {stream: [13, 14, 15]}."""
    built = {s: model.reassembly_counters(s) for s in expected}
    if built != expected:
        return [f"model counts {built}, the test was built for {expected}"]
    return []


def drop_reasons(model, stream):
    return sorted({e.reason for e in model.reassembly_events(stream) if e.kind == "entry dropped"})


def line_cycles(length):
    """Radio cycles one frame of `length` bytes takes on the line, preamble and gap included."""
    return (length + PREAMBLE_BYTES + GAP_BYTES) * 8 / LINE_RATE * 1e12 / RADIO_PERIOD_PS


def line_load(env, port, start, end):
    """Share of the line the port's arrivals took between radio cycles start and end."""
    busy = sum(line_cycles(len(a.data)) for a in env.mac_monitor.arrivals if a.port == port and start <= a.time < end)
    return busy / (end - start)


async def setup_with(dut, seed, streams, taps, **changes):
    """As setup, with coefficient set 0 holding `taps` and the stream configurations changed as given."""
    env, first, faults = await bring_up(dut, P)
    rng = random.Random(seed)
    await env.set_reassembly(True)
    arm = await env.frame_now() + 2
    await env.set_coefficients(0, taps)
    plans = make_plans(streams, arm)
    for plan in plans:
        plan.cfg = dataclasses.replace(plan.cfg, **changes)
        await program_stream(env, plan)
        await env.set_eaxc(1 - plan.port, plan.entry, plan.eaxc_id, plan.stream)
    return env, first, faults, rng, arm, plans


# Table full and recovery

FULL_STREAMS = [
    (0, PACK_16, 0, 0x0F70, 2, 120),
    (1, PACK_16, 1, 0x0F71, 4, 60),
]
BURST = 20
BURST_SPACING = 100
# stream 0 keeps about three messages in progress, so each new one finds the table full while the burst lasts
FULL_SPACING = 700
# the burst's last entries time out once stream 0 has stopped evicting them
FULL_TIMEOUT = 6000


def table_full_stimulus(plans, first, arm, rng):
    """Stream 1 opens BURST messages with fragment 0 alone, 100 cycles apart, so the table overflows. Stream 0
    then sends every message of two frames in three fragments, 700 cycles apart, and each new message that
    finds the table full evicts the oldest entry of the burst. The rest of the burst times out. Fragments 0
    and 1 of stream 0's first message go on both ports at once."""
    keep, burst = plans
    schedule = []
    messages = sized_messages(keep, [arm, arm + 1], rng, [keep.size])
    start = air(first, P, keep.cfg, arm, 0) - LEAD - 2 * FULL_SPACING - 400 - BURST * BURST_SPACING
    for n, message in enumerate(sized_messages(burst, [arm], rng, [burst.size])[:BURST]):
        packets = fragments_of(burst, message, sample_split(rng, message, 3))
        schedule.append((start + n * BURST_SPACING, burst.port, packets[0], False))
    for n, message in enumerate(messages):
        finish = air(first, P, keep.cfg, message.frame, message.index) - LEAD
        packets = fragments_of(keep, message, sample_split(rng, message, 3))
        sends = fragment_schedule(keep, message, packets, finish, spacing=FULL_SPACING)
        if n == 0:
            sends[1] = (sends[0][0], 1 - keep.port, packets[1], False)
        schedule += sends
    return schedule, len(messages)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_table_full_recovery(dut):
    """More than 16 messages in progress, then new messages reassembled once the burst has ended.

    Every new message while the table is full drops the entry created earliest and takes its place."""
    env, first, faults, rng, arm, plans = await setup(dut, 211, FULL_STREAMS, timeout=FULL_TIMEOUT)
    schedule, sent = table_full_stimulus(plans, first, arm, rng)
    check_short_fragments(plans, schedule)
    await env.send_at(schedule)
    await played(env, first, arm, 2)
    model = env.model()
    faults += await end_checks(env, model, [p.stream for p in plans], 2, irq_expected=regs.IRQ_REASSEMBLY_DROP)
    faults += count_faults(model, {0: [sent, 0, 0], 1: [0, 0, BURST]})
    evicted = sum(1 for e in model.reassembly_events(1) if e.reason == "table full")
    cocotb.log.info(f"model: {evicted} of the burst's entries evicted, the rest timed out")
    if evicted <= BURST - TABLE_ENTRIES or drop_reasons(model, 1) != ["table full", "timeout"]:
        faults.append(f"model evicts {evicted} entries and drops for {drop_reasons(model, 1)}, the test was "
                      f"built for evictions after the burst and timeouts")
    faults += on_time_faults(model, [0], sent)
    report(env, faults)


# An entry evicted while its join is on its way

EVICT_STREAMS = [
    (6, PACK_16, 0, 0x0F90, 3, 120),
    (7, PACK_16, 1, 0x0F91, 13, 369),
]
EVICT_TIMEOUT = 4096
NEW_SEQ = 16


def eviction_stimulus(plans, first, arm, rng):
    """Stream 6 opens messages 0 to 15 with fragment 0 alone, which fills the table. Fragment 1 of message 0,
    which owes a join, is followed on the same port by fragment 0 of message 16, which evicts message 0's
    entry a few cycles after the join was asked for. Port 1 meanwhile carries full-size messages of stream 7
    far ahead of their air time, each classed early, so the buffer is busy taking and freeing cells. Messages
    1 to 15 time out."""
    held, busy = plans
    messages = sized_messages(held, [arm, arm + 1], rng, [held.size])
    packets = {m.seq: fragments_of(held, m, sample_split(rng, m, 3)) for m in messages[:NEW_SEQ + 1]}
    new = messages[NEW_SEQ]
    finish = air(first, P, held.cfg, new.frame, new.index) - LEAD
    meet = finish - 2 * SPACING
    schedule = [(meet - 2000 - 100 * (NEW_SEQ - seq), held.port, packets[seq][0], False) for seq in range(NEW_SEQ)]
    schedule.append((meet, held.port, packets[0][1], False))
    schedule += fragment_schedule(held, new, packets[NEW_SEQ], finish)
    for message in sized_messages(busy, [arm + 3, arm + 4], rng, [busy.size]):
        schedule.append((meet - 1200, busy.port, iq_packet(message), False))
    return schedule


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_eviction_after_join(dut):
    """The entry created earliest is evicted just after a fragment that owes it a join. Its chains may go back
    only once the join has landed, and every cell comes back."""
    env, first, faults, rng, arm, plans = await setup(dut, 241, EVICT_STREAMS, timeout=EVICT_TIMEOUT)
    schedule = eviction_stimulus(plans, first, arm, rng)
    check_short_fragments(plans, schedule)
    await env.send_at(schedule)
    await played(env, first, arm, 2)
    model = env.model()
    faults += await end_checks(env, model, [p.stream for p in plans], 2, irq_expected=regs.IRQ_REASSEMBLY_DROP)
    faults += count_faults(model, {6: [1, 0, NEW_SEQ], 7: [0, 0, 0]})
    first_drop = next((e for e in model.reassembly_events(6) if e.kind == "entry dropped"), None)
    if first_drop is None or (first_drop.seq, first_drop.reason, first_drop.fragments) != (0, "table full", 2):
        faults.append(f"model drops first {first_drop}, the test was built for message 0 evicted with two "
                      f"fragments")
    report(env, faults)


# One lost fragment and the sequence numbers that follow it

STALE_STREAMS = [(3, PACK_16, 0, 0x0F73, 5, 32)]
STALE_FRAMES = 10
STALE_LEAD = 2900
STALE_JITTER = 150
LOST_SEQ = 2




def stale_stimulus(plans, first, arm, rng):
    """Every message of STALE_FRAMES frames in two fragments cut inside a sample, alternating between the
    ports. Fragment 0 of message LOST_SEQ never comes."""
    plan = plans[0]
    schedule = []
    messages = sized_messages(plan, range(arm, arm + STALE_FRAMES), rng, [plan.size])
    for message in messages:
        finish = air(first, P, plan.cfg, message.frame, message.index) - STALE_LEAD
        finish += rng.randint(-STALE_JITTER, STALE_JITTER)
        packets = fragments_of(plan, message, [len(message.sample_bytes()) // 2 + 1])
        port = message.seq % 2
        sends = fragment_schedule(plan, message, packets, finish, ports={0: port, 1: port}, spacing=20)
        if message.seq == LOST_SEQ and message.frame == arm:
            sends = sends[1:]
        schedule += sends
    return schedule, len(messages)


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def test_stale_after_loss(dut):
    """One lost fragment followed by more than 512 messages of the same stream. The entry it leaves is dropped
    once its sequence number lies 64 behind, so message LOST_SEQ + 256 is joined from its own fragments."""
    # short messages need a short lead, or the ones ahead of playout fall outside the sequence window
    env, first, faults, rng, arm, plans = await setup_with(dut, 223, STALE_STREAMS, [TAP], late=2048, early=6144)
    plan = plans[0]
    schedule, sent = stale_stimulus(plans, first, arm, rng)
    if sent < 513:
        faults.append(f"only {sent} messages sent")
    check_short_fragments(plans, schedule)
    await env.send_at(schedule)
    await played(env, first, arm, STALE_FRAMES)
    model = env.model()
    faults += await end_checks(env, model, [plan.stream], STALE_FRAMES, irq_expected=regs.IRQ_REASSEMBLY_DROP)
    faults += count_faults(model, {plan.stream: [sent - 1, 0, 1]})
    if drop_reasons(model, plan.stream) != ["behind the newest"]:
        faults.append(f"model drops for {drop_reasons(model, plan.stream)}, the test was built for the stale rule")
    again = [j for j in model.reassembled(plan.stream) if j.seq == LOST_SEQ]
    if len(again) < 2 or any(len(j.fragments) != 2 or j.fragments[0].arrival > j.fragments[1].arrival + 1000
                             for j in again):
        faults.append(f"model joins sequence number {LOST_SEQ} {len(again)} times, expected twice from the "
                      f"message's own fragments")
    faults += on_time_faults(model, [plan.stream], sent - 1)
    report(env, faults)


# Sixteen messages whose last fragments come together

# Fragments of 20 sample bytes give each cell 5 samples, above the 4.7 that a 122.88 Msps stream needs with up
# to four streams running
INTERLEAVED_STREAMS = [
    (4, PACK_16, 0, 0x0F74, 6, 160),
    (5, PACK_16, 1, 0x0F75, 7, 160),
]
INTERLEAVED_PER_STREAM = 8
INTERLEAVED_FRAGMENTS = 32
# lead of the first message of each stream ahead of its last fragment's send time, above the late limit
FINAL_MARGIN = 400


def interleaved_stimulus(plans, first, arm, rng):
    """The first eight messages of frame arm + 1 of both streams, each in 32 fragments of 20 bytes. Fragments
    0 to 30 go round robin over the 16 messages and both ports, and the 16 last fragments are queued together,
    eight on each port, so that the first message of each stream arrives a few hundred cycles above its late
    limit."""
    entries = []
    for plan in plans:
        for message in sized_messages(plan, [arm + 1], rng, [plan.size])[:INTERLEAVED_PER_STREAM]:
            length = len(message.sample_bytes())
            step = length // INTERLEAVED_FRAGMENTS
            entries.append((plan, message, fragments_of(plan, message, list(range(step, length, step)))))
    final = min(air(first, P, plan.cfg, arm + 1, 0) - plan.cfg.late for plan in plans) - FINAL_MARGIN
    schedule = []
    early = final - 4000
    rounds = INTERLEAVED_FRAGMENTS - 1
    for k in range(rounds):
        for n, (plan, message, packets) in enumerate(entries):
            send = early + round((k * len(entries) + n) * 3500 / (rounds * len(entries)))
            schedule.append((send, (k + n) % 2, packets[k], False))
    for n, (plan, message, packets) in enumerate(entries):
        schedule.append((final, n % 2, packets[-1], False))
    return schedule, len(entries)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_interleaved_completion(dut):
    """Sixteen messages of 32 fragments, interleaved, complete within a few cycles of each other. Every one is
    classed on time and played, so the join writes owed at completion stay within the gate guard."""
    env, first, faults, rng, arm, plans = await setup(dut, 227, INTERLEAVED_STREAMS)
    schedule, sent = interleaved_stimulus(plans, first, arm, rng)
    if sent != TABLE_ENTRIES:
        faults.append(f"{sent} messages in progress, the test was built for {TABLE_ENTRIES}")
    check_short_fragments(plans, schedule)
    await env.send_at(schedule)
    await played(env, first, arm, 2)
    model = env.model()
    faults += await end_checks(env, model, [p.stream for p in plans], 2, irq_expected=0)
    faults += count_faults(model, {p.stream: [INTERLEAVED_PER_STREAM, 0, 0] for p in plans})
    faults += on_time_faults(model, [p.stream for p in plans], sent)
    for plan in plans:
        low = min(air(first, P, plan.cfg, j.frame, j.index) - j.arrival for j in model.reassembled(plan.stream))
        cocotb.log.info(f"stream {plan.stream}: least lead at completion {low} cycles, late limit {plan.cfg.late}")
        if low > plan.cfg.late + 2 * FINAL_MARGIN:
            faults.append(f"stream {plan.stream}: least lead {low}, so the test no longer tests the gate guard")
    report(env, faults)


# One-cell fragments at line rate

LINE_STREAMS = [(s, PACK_16, s // 4, 0x0F80 + s, s + 8, 336) for s in range(8)]
LINE_FRAMES = 2
LINE_JITTER = 300


def line_rate_stimulus(plans, first, arm, rng):
    """Every message of LINE_FRAMES frames of eight streams in one-cell fragments of 64 sample bytes, four
    streams on each port. They ask for a little more than the line can carry, so both ports run back to back."""
    schedule = []
    sent = 0
    for plan in plans:
        for message in sized_messages(plan, range(arm, arm + LINE_FRAMES), rng, [plan.size]):
            length = len(message.sample_bytes())
            packets = fragments_of(plan, message, list(range(64, length, 64)))
            finish = air(first, P, plan.cfg, message.frame, message.index) - LEAD
            finish += rng.randint(-LINE_JITTER, LINE_JITTER)
            schedule += fragment_schedule(plan, message, packets, finish, spacing=8)
            sent += 1
    return schedule, sent


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_one_cell_line_rate(dut):
    """One-cell fragments on both ports at line rate. No frame is dropped for lack of a cell, and every
    message is on time and played."""
    # eight streams at 122.88 Msps fill the resampler only at 3/2
    env, first, faults, rng, arm, plans = await setup_with(dut, 229, LINE_STREAMS, design_taps(3, 2, 48), L=3, M=2,
                                                           gain=GAIN_UNITY)
    await env.write(regs.HIGH_WATER, 0)
    schedule, sent = line_rate_stimulus(plans, first, arm, rng)
    check_short_fragments(plans, schedule)
    await env.send_at(schedule)
    await played(env, first, arm, LINE_FRAMES)
    model = env.model()
    faults += await end_checks(env, model, [p.stream for p in plans], LINE_FRAMES, irq_expected=0)
    for port in range(2):
        if model.port_counters(port)[RX_NO_CELL]:
            faults.append(f"model counts port {port} frames without a cell")
        load = line_load(env, port, first + arm * P - LEAD, first + (arm + LINE_FRAMES - 1) * P - LEAD)
        cocotb.log.info(f"port {port}: {load:.3f} of the line")
        if load < 0.9:
            faults.append(f"port {port} carried only {load:.3f} of the line")
    faults += count_faults(model, {p.stream: [sent // len(plans), 0, 0] for p in plans})
    faults += on_time_faults(model, [p.stream for p in plans], sent)
    peak = await env.read(regs.HIGH_WATER)
    cocotb.log.info(f"peak buffer occupancy {peak} cells")
    report(env, faults)


# A fragment's tail cell reused as a message's last cell

REUSE_STREAMS = [
    (6, PACK_16, 0, 0x0F86, 10, 8),
    (7, PACK_16, 1, 0x0F87, 11, 5),
]
CYCLE_MESSAGES = 256
CYCLE_FRAGMENTS = 32
REUSE_GAP = 60
REUSE_FRAMES = 2


def cycle_stimulus(plan, start, rng):
    """CYCLE_MESSAGES messages of 32 one-byte fragments, back to back on both ports. Each claims one sample
    more than it carries, so it is dropped when complete, after its 31 joins have written a byte count of 1
    into the tails. Together they take 8,192 cells, so every cell of the buffer passes through once."""
    schedule = []
    for seq in range(CYCLE_MESSAGES):
        samples, _ = random_samples(rng, PACK_16, CYCLE_FRAGMENTS // 4, plan.amplitude)
        message = IqMessage(plan.eaxc_id, seq, 0, 0, CYCLE_FRAGMENTS // 4 + 1, PACK_16, samples)
        body = message.sample_bytes()
        port = seq % 2
        for k in range(CYCLE_FRAGMENTS):
            packet = fragment_packet(message, k, k == CYCLE_FRAGMENTS - 1, body[k:k + 1])
            schedule.append((start + seq // 2 * 300 + k, port, packet, False))
    return schedule


def reuse_stimulus(plan, first, frames, rng):
    """Single-cell messages of 20 bytes every REUSE_GAP samples of `frames`, each one the only and last cell."""
    schedule = []
    n_in = plan.cfg.n_in(P)
    seq = 0
    for frame in frames:
        for index in range(0, n_in, REUSE_GAP):
            samples, _ = random_samples(rng, PACK_16, plan.size, plan.amplitude)
            message = IqMessage(plan.eaxc_id, seq, frame, index, plan.size, PACK_16, samples)
            send = air(first, P, plan.cfg, frame, index) - LEAD + rng.randint(-200, 200)
            schedule.append((send, plan.port, iq_packet(message), False))
            seq += 1
    return schedule


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def test_tail_cell_reuse(dut):
    """Fragment tails left with a link byte count of 1, then reused as the only cell of 20-byte messages,
    which must play all 20 bytes."""
    env, first, faults, rng, arm, plans = await setup(dut, 233, REUSE_STREAMS)
    cycle, reuse = plans
    start = env.radio_cycle() + 200
    schedule = cycle_stimulus(cycle, start, rng)
    check_short_fragments(plans, schedule)
    await env.send_at(schedule)
    await env.drain()
    await env.wait_radio(env.radio_cycle() + CLASS_DELAY)
    free = await env.read(regs.FREE_CELLS)
    if free != regs.NUM_CELLS:
        faults.append(f"FREE_CELLS {free} after the dropped fragments")

    # the single-cell messages start two frames on, and the first ones take the cells freed last
    begin = (env.radio_cycle() + LEAD + 2 * P - first) // P
    frames = range(begin, begin + REUSE_FRAMES)
    schedule = reuse_stimulus(reuse, first, frames, rng)
    check_short_fragments(plans, schedule)
    await env.send_at(schedule)
    await played(env, first, begin, REUSE_FRAMES)
    model = env.model()
    faults += await end_checks(env, model, [cycle.stream, reuse.stream], begin - arm + REUSE_FRAMES,
                               irq_expected=regs.IRQ_REASSEMBLY_DROP)
    faults += count_faults(model, {cycle.stream: [0, 0, CYCLE_MESSAGES], reuse.stream: [0, 0, 0]})
    expected = len(range(0, reuse.cfg.n_in(P), REUSE_GAP)) * REUSE_FRAMES
    faults += on_time_faults(model, [reuse.stream], expected)
    report(env, faults)


# Timeout

TIMEOUT_STREAMS = [(2, PACK_16, 0, 0x0F82, 12, 120)]
SHORT_TIMEOUT = 2048
# arrivals stay this far from the cycle an entry is due to time out, past the 64 cycles it may take
TIMEOUT_MARGIN = 300
# seq: (send cycles of fragments 0 to 2 before the message's finish, or None where the fragment is lost)
TIMEOUT_CASES = {
    2: (2 * SPACING, None, 0),
    4: (SHORT_TIMEOUT + 64 + TIMEOUT_MARGIN + 2 * SPACING, SHORT_TIMEOUT + 64 + TIMEOUT_MARGIN + SPACING, 0),
    6: (SHORT_TIMEOUT - TIMEOUT_MARGIN, SHORT_TIMEOUT - TIMEOUT_MARGIN - SPACING, 0),
}


def timeout_stimulus(plans, first, arm, rng):
    """Every message of two frames in three fragments. Message 2 loses fragment 1 and times out. Fragment 2 of
    message 4 comes well after its entry has timed out, so it opens an entry of its own that times out too.
    Message 6 completes well inside the timeout."""
    plan = plans[0]
    schedule = []
    messages = sized_messages(plan, [arm, arm + 1], rng, [plan.size])
    for message in messages:
        finish = air(first, P, plan.cfg, message.frame, message.index) - LEAD
        packets = fragments_of(plan, message, sample_split(rng, message, 3))
        offsets = TIMEOUT_CASES.get(message.seq, (2 * SPACING, SPACING, 0))
        schedule += [(finish - offset, plan.port, packet, False)
                     for offset, packet in zip(offsets, packets) if offset is not None]
    return schedule, len(messages)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_timeout_outside_window(dut):
    """A short REASSEMBLY_TIMEOUT drops entries, with every arrival well outside the 64 cycles in which an
    entry may or may not have gone."""
    env, first, faults, rng, arm, plans = await setup(dut, 239, TIMEOUT_STREAMS, timeout=SHORT_TIMEOUT)
    plan = plans[0]
    schedule, sent = timeout_stimulus(plans, first, arm, rng)
    check_short_fragments(plans, schedule)
    await env.send_at(schedule)
    await played(env, first, arm, 2)
    model = env.model()
    faults += await end_checks(env, model, [plan.stream], 2, irq_expected=regs.IRQ_REASSEMBLY_DROP)
    faults += count_faults(model, {plan.stream: [sent - 2, 0, 3]})
    if drop_reasons(model, plan.stream) != ["timeout"]:
        faults.append(f"model drops for {drop_reasons(model, plan.stream)}, the test was built for timeouts")
    faults += on_time_faults(model, [plan.stream], sent - 2)
    report(env, faults)
