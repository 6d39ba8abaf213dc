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
from cocotb.triggers import Timer  # noqa: E402

import regs  # noqa: E402
from ecpri import (GROUP, PACK_16, PACK_BFP9, PACK_BFP12, RX_ACCEPTED, RX_FRAGMENTED, IqMessage,  # noqa: E402
                   parse_frame)
from frames import fragment_packet, iq_packet  # noqa: E402
from playout import CLASS_DELAY, STOP_TIME  # noqa: E402
from resampler import D_ALIGN  # noqa: E402
from short_fragments import played_messages, short_fragment_faults  # noqa: E402
from stimulus import (COUNTER_SLACK, StreamPlan, air, check_port_counters, compare_outputs,  # noqa: E402
                      counter_faults, gate, program_stream, random_samples, read_stream_counters)
from test_ecc import (JITTER, LEAD, P, TA, TAP, Injector, Shot, _send, at, bound_faults, check_irq,  # noqa: E402
                      ecc_read_faults, model_with, plain_config, run_schedule)
from test_top import bring_up, log_model, report  # noqa: E402

SPACING = 60
# a short timeout, still well above the spread of one message's fragments
TIMEOUT = 4096
COUNTER_NAMES = ("REASSEMBLED", "FRAGMENTS_DROPPED", "ENTRIES_DROPPED")
# CFG rate field
RATE_122 = 0
RATE_61 = 1
RATE_30 = 2


# Messages and their fragments

def sized_messages(plan, frames, rng, sizes, first_seq=0):
    """Messages covering the given frames in order, their sample counts taken from sizes in turn."""
    n_in = plan.cfg.n_in(P)
    out = []
    seq = first_seq
    turn = 0
    for frame in frames:
        index = 0
        while index < n_in:
            count = min(sizes[turn % len(sizes)], n_in - index)
            turn += 1
            samples, shifts = random_samples(rng, plan.cfg.packing, count, plan.amplitude)
            out.append(IqMessage(plan.eaxc_id, seq & 0xFF, frame & 0xFFFF, index, count, plan.cfg.packing,
                                 samples, shifts))
            seq += 1
            index += count
    return out


def sample_split(rng, message, pieces):
    """Cuts of the message's sample bytes into `pieces` fragments, at least one of them inside a sample or a
    block floating point group."""
    length = len(message.sample_bytes())
    pieces = min(pieces, length)
    unit = 4 if message.packing == PACK_16 else 1 + 2 * GROUP * (9 if message.packing == PACK_BFP9 else 12) // 8
    while True:
        cuts = sorted(rng.sample(range(1, length), pieces - 1))
        if any(cut % unit for cut in cuts):
            return cuts


def one_byte_split(message):
    length = len(message.sample_bytes())
    return list(range(1, min(length, 32)))


def fragments_of(plan, message, cuts, vlan=None):
    body = message.sample_bytes()
    edges = [0] + list(cuts) + [len(body)]
    return [fragment_packet(message, k, k == len(edges) - 2, body[a:b], vlan)
            for k, (a, b) in enumerate(zip(edges, edges[1:]))]


def fragment_schedule(plan, message, packets, finish, order=None, ports=None, spacing=SPACING):
    """(send cycle, port, packet, bad_fcs) of each fragment, sent in `order` (subsequence numbers) so that the
    last one sent goes at `finish`."""
    order = list(range(len(packets))) if order is None else order
    ports = ports or {k: plan.port for k in range(len(packets))}
    last = len(order) - 1
    return [(finish - (last - n) * spacing, ports[k], packets[k], False) for n, k in enumerate(order)]


def finish_time(first, plan, message, rng, lead=LEAD):
    return air(first, P, plan.cfg, message.frame, message.index) - lead + rng.randint(-JITTER, JITTER)


# Checks

def check_short_fragments(plans, schedule):
    """Fails the test before it runs where its schedule of (send cycle, port, packet, ...) items breaks the rule
    for short fragments, because such a stream may run its FIFO dry and play last-guard zeros."""
    table = [(True, plan.eaxc_id, plan.stream) for plan in plans]
    packings = {plan.stream: plan.cfg.packing for plan in plans}
    arrivals = [parse_frame(bytes(item[2]), False, table, packings, reassembly=True)
                for item in sorted(schedule, key=lambda item: item[0])]
    faults = short_fragment_faults(played_messages(arrivals), {plan.stream: plan.cfg.cps for plan in plans},
                                   len(plans))
    assert not faults, "\n".join(faults)


async def read_reassembly_counters(env, streams):
    start = env.radio_cycle()
    values = {s: await env.reassembly_counters(s) for s in streams}
    return values, start, env.radio_cycle()


def reassembly_faults(model, values, start, end):
    """Counters 13 to 15 read between start and end against the model, which must agree at both ends."""
    faults = []
    for stream, seen in values.items():
        low = model.reassembly_counters(stream, start - COUNTER_SLACK, latest=True)
        high = model.reassembly_counters(stream, end)
        for name, value, least, most in zip(COUNTER_NAMES, seen, low, high):
            if least != most:
                faults.append(f"stream {stream} {name}: test reads while it may move ({least}..{most})")
            elif value != least:
                faults.append(f"stream {stream} {name}: expected {least}, read {value}")
    return faults


async def zero_fill_faults(env, streams, quiet_end):
    """Reads counter 7 of each stream, which must come before quiet_end, and returns a check to run on the model."""
    start = env.radio_cycle()
    values = {s: await env.read_counter(regs.stream_counter(s, 7)) for s in streams}
    end = env.radio_cycle()
    late = end > quiet_end

    def check(model):
        faults = [f"zero-fill counters read up to cycle {end}, past the quiet time ending at {quiet_end}"] if late \
            else []
        for s, value in values.items():
            low = model.stream_counters(s, start - COUNTER_SLACK, latest=True)[7]
            high = model.stream_counters(s, end)[7]
            if low != high:
                faults.append(f"stream {s} zero-filled samples: test reads while it may move ({low}..{high})")
            elif value != low:
                faults.append(f"stream {s} zero-filled samples: expected {low}, read {value}")
        return faults
    return check


async def end_checks(env, model, streams, frames, irq_expected=None, other_irq=0):
    """Outputs, every counter, port outcomes, free cells and IRQ_STATUS once the frames have played out.
    other_irq holds the status bits other than REASSEMBLY_DROP that the test sets."""
    faults = list(model.warnings)
    for s in streams:
        faults += compare_outputs(env, model, s, frames)
    log_model(model)
    for s in streams:
        cocotb.log.info(f"model stream {s}: reassembly counters {model.reassembly_counters(s)}")
        values, start, end = await read_stream_counters(env, s)
        faults += counter_faults(model, s, values, start, end, skip=(7,))
    values, start, end = await read_reassembly_counters(env, streams)
    faults += reassembly_faults(model, values, start, end)
    faults += await check_port_counters(env, model)
    free = await env.read(regs.FREE_CELLS)
    if free != regs.NUM_CELLS:
        faults.append(f"FREE_CELLS {free} after every message played out")
    certain, possible = model.reassembly_irq(env.radio_cycle())
    if irq_expected is not None and certain != irq_expected:
        faults.append(f"model sets IRQ bits {certain:#x}, the test was built for {irq_expected:#x}")
    status = await env.read(regs.IRQ_STATUS)
    if certain != possible or status != certain | other_irq:
        faults.append(f"IRQ_STATUS {status:#x}, expected {certain | other_irq:#x}"
                      + ("" if certain == possible else f" to {possible | other_irq:#x}"))
    return faults


def make_plans(streams, arm):
    """Plans of (stream, packing, port, eaxc_id, entry, size) rows, each at 122.88 Msps unless a seventh field
    gives its rate."""
    plans = []
    for stream, packing, port, eaxc_id, entry, size, *rate in streams:
        cfg = dataclasses.replace(plain_config(packing, arm), rate=rate[0] if rate else RATE_122)
        plans.append(StreamPlan(stream, cfg, port, eaxc_id, entry, size))
    return plans


async def setup(dut, seed, streams, timeout=None):
    """Bring-up with REASSEMBLY set, unity taps and the given streams enabled from frame_now + 2."""
    env, first, faults = await bring_up(dut, P)
    rng = random.Random(seed)
    await env.set_reassembly(True)
    if timeout is not None:
        await env.set_reassembly_timeout(timeout)
    arm = await env.frame_now() + 2
    await env.set_coefficients(0, [TAP])
    plans = make_plans(streams, arm)
    for plan in plans:
        await program_stream(env, plan)
        # the other port knows the stream too, for fragments sent there
        await env.set_eaxc(1 - plan.port, plan.entry, plan.eaxc_id, plan.stream)
    return env, first, faults, rng, arm, plans


def quiet_end(first, plans, frame):
    """Gate of sample 0 of `frame`, from which every stream zero-fills again."""
    return min(gate(first, P, plan.cfg, frame, 0) for plan in plans)


async def played(env, first, arm, frames):
    await env.wait_radio(first + (arm + frames) * P + TA + D_ALIGN + 200)


async def wait_stopped(env, stream, faults):
    for _ in range(100):
        if await env.read(regs.STREAM_STOPPED) & 1 << stream:
            return
        await Timer(200, "ns")
    faults.append(f"stream {stream} not stopped within 20 us")


# Stimulus of each test, kept apart from the bench so that it can be run through the model alone

# One-byte fragments give a cell about one sample, which only a 30.72 Msps stream can afford, so the short
# messages go on streams 0 to 2 and the faster streams get the longer cuts.
PACKING_STREAMS = [
    (0, PACK_16, 0, 0x0F00, 2, 240, RATE_30),
    (1, PACK_BFP9, 1, 0x0F01, 4, 120, RATE_30),
    (2, PACK_BFP12, 0, 0x0F02, 6, 120, RATE_30),
    (3, PACK_16, 1, 0x0F03, 8, 240, RATE_122),
    (4, PACK_BFP12, 0, 0x0F04, 10, 156, RATE_61),
]


def packings_stimulus(plans, first, arm, rng):
    """Two frames per stream. Every fifth message goes whole, messages of 40 bytes or less in one-byte
    fragments, the rest in 2 to 5 fragments cut at random bytes. Stream 2 alternates between the ports."""
    sizes = {0: [8, 232, 240, 120, 240], 1: [12, 108, 120, 240], 2: [12, 156, 120], 3: [240, 232, 120],
             4: [156, 120, 24]}
    schedule = []
    fragmented = 0
    for plan in plans:
        for message in sized_messages(plan, [arm, arm + 1], rng, sizes[plan.stream]):
            finish = finish_time(first, plan, message, rng)
            if message.seq % 5 == 4:
                schedule.append((finish, plan.port, iq_packet(message), False))
                continue
            small = len(message.sample_bytes()) <= 40
            cuts = one_byte_split(message) if small else sample_split(rng, message, rng.randint(2, 5))
            packets = fragments_of(plan, message, cuts)
            ports = {k: (plan.port + k) % 2 for k in range(len(packets))} if plan.stream == 2 else None
            schedule += fragment_schedule(plan, message, packets, finish, ports=ports,
                                          spacing=12 if small else SPACING)
            fragmented += 1
    return schedule, fragmented


ORDER_STREAMS = [
    (0, PACK_16, 0, 0x0F10, 1, 240),
    (4, PACK_BFP12, 1, 0x0F14, 3, 120),
    (5, PACK_BFP9, 1, 0x0F15, 9, 240),
]


def order_stimulus(plans, first, arm, rng):
    """Stream 0 sends its fragments reversed, each on a random port and spread wider than the message spacing,
    so neighbours interleave. Stream 5 shuffles them, and stream 4 sends whole messages on both ports."""
    schedule = []
    for plan in plans:
        for message in sized_messages(plan, [arm, arm + 1], rng, [plan.size]):
            finish = finish_time(first, plan, message, rng)
            if plan.stream == 4:
                schedule.append((finish, message.seq % 2, iq_packet(message), False))
                continue
            packets = fragments_of(plan, message, sample_split(rng, message, rng.randint(3, 6)))
            count = len(packets)
            if plan.stream == 0:
                order = list(reversed(range(count)))
                ports = {k: rng.randint(0, 1) for k in range(count)}
                schedule += fragment_schedule(plan, message, packets, finish, order, ports, spacing=310)
            else:
                order = list(range(count))
                rng.shuffle(order)
                schedule += fragment_schedule(plan, message, packets, finish, order, spacing=230)
    return schedule


LOSS_STREAMS = [
    (3, PACK_16, 0, 0x0F23, 5, 240),
    (6, PACK_BFP9, 1, 0x0F26, 2, 240),
]
# (stream, seq) of the damaged messages, all in frame arm
LOSSES = {(3, 1): "head lost", (3, 3): "middle lost", (3, 4): "copy before", (6, 2): "copy after",
          (6, 4): "middle lost", (6, 0): "copy before"}
LOSS_COUNTS = {3: [19, 1, 2], 6: [20, 1, 2]}


def loss_stimulus(plans, first, arm, rng):
    """Three frames per stream, each message in four fragments, with the damage of LOSSES in frame arm."""
    schedule = []
    for plan in plans:
        for message in sized_messages(plan, [arm, arm + 1, arm + 2], rng, [plan.size]):
            finish = finish_time(first, plan, message, rng)
            packets = fragments_of(plan, message, sample_split(rng, message, 4))
            sends = fragment_schedule(plan, message, packets, finish)
            what = LOSSES.get((plan.stream, message.seq))
            if what == "head lost":
                sends = sends[1:]
            elif what == "middle lost":
                sends = sends[:2] + sends[3:]
            elif what == "copy before":
                sends.insert(2, (sends[1][0] + SPACING // 2, plan.port, packets[1], False))
            elif what == "copy after":
                sends.append((finish + SPACING, plan.port, packets[2], False))
            schedule += sends
    return schedule


MALFORMED_STREAMS = [
    (7, PACK_16, 1, 0x0F37, 8, 240),
    (2, PACK_BFP12, 0, 0x0F32, 1, 120),
]
BROKEN = {(7, 1): "short", (7, 3): "second E", (2, 2): "long", (2, 5): "above last"}
BROKEN_DROPS = [(2, 2, "length"), (2, 5, "malformed"), (7, 1, "length"), (7, 3, "malformed")]


def malformed_stimulus(plans, first, arm, rng):
    """Two frames per stream, each message in three fragments, with the faults of BROKEN."""
    schedule = []
    for plan in plans:
        for message in sized_messages(plan, [arm, arm + 1], rng, [plan.size]):
            finish = finish_time(first, plan, message, rng)
            body = message.sample_bytes()
            cuts = sample_split(rng, message, 3)
            parts = [body[a:b] for a, b in zip([0] + cuts, cuts + [len(body)])]
            flags = [(k, k == 2) for k in range(3)]
            what = BROKEN.get((plan.stream, message.seq))
            if what == "short":
                parts[2] = parts[2][:-1]
            elif what == "long":
                parts[1] += bytes([0x5A])
            elif what == "second E":
                flags = [(0, False), (2, True), (1, True)]
                parts = [parts[0], parts[2], parts[1]]
            elif what == "above last":
                # fragment 0 never comes, so no entry is left behind
                flags = [(1, True), (2, False)]
                parts = [parts[1], parts[2]]
            packets = [fragment_packet(message, k, last, part) for (k, last), part in zip(flags, parts)]
            schedule += [(finish - (len(packets) - 1 - n) * SPACING, plan.port, packet, False)
                         for n, packet in enumerate(packets)]
    return schedule


STOP_STREAMS = [
    (1, PACK_16, 0, 0x0F41, 3, 240),
    (5, PACK_BFP9, 1, 0x0F45, 7, 120),
]
STOPPED_STREAM = 1
HELD = 5


def stop_time(first, arm):
    return first + arm * P + 3 * P // 4


def stop_stimulus(plans, first, arm, rng):
    """Stream 1 holds HELD entries when it stops three quarters into frame arm, and their last fragments come
    after the stop. Its later messages are not sent. Stream 5 plays on."""
    plan = plans[0]
    stop_at = stop_time(first, arm)
    schedule = []
    held = []
    for message in sized_messages(plan, [arm, arm + 1, arm + 2], rng, [plan.size]):
        finish = finish_time(first, plan, message, rng)
        packets = fragments_of(plan, message, sample_split(rng, message, 3))
        if finish < stop_at - 1000:
            schedule += fragment_schedule(plan, message, packets, finish)
        elif finish > stop_at + 500 and len(held) < HELD:
            held.append(message.seq)
            n = len(held)
            schedule += [(stop_at - 1500 + 40 * n, plan.port, packets[0], False),
                         (stop_at - 1400 + 40 * n, plan.port, packets[1], False),
                         (stop_at + 2000 + 40 * n, plan.port, packets[2], False)]
    for message in sized_messages(plans[1], [arm, arm + 1], rng, [plans[1].size]):
        finish = finish_time(first, plans[1], message, rng)
        packets = fragments_of(plans[1], message, sample_split(rng, message, 2))
        schedule += fragment_schedule(plans[1], message, packets, finish)
    return schedule, held


ECC_STREAMS = [
    (0, PACK_16, 0, 0x0F60, 2, 240),
    (1, PACK_BFP9, 1, 0x0F61, 5, 240),
]
# (stream, seq): cuts, and the subsequence that takes the flip with the cell, word and bits of the flip. Each
# names the fragment's last cell. The last one hits a word past the fragment's 30 bytes, so it zeroes nothing.
ECC_SHOTS = {
    (0, 1): ([300, 403], 1, Shot(1, 1, 3, 70)),
    (0, 4): ([500, 901], 2, Shot(0, 0, 128, 129)),
    (1, 2): ([170, 300], 0, Shot(2, 2, 9, 100)),
    (1, 5): ([200, 230], 1, Shot(0, 3, 20, 21)),
}


def ecc_stimulus(plans, first, arm, rng):
    """(send cycle, port, packet, shot or None, where) of every fragment, each message in three fragments."""
    sends = []
    for plan in plans:
        for message in sized_messages(plan, [arm, arm + 1], rng, [plan.size]):
            finish = finish_time(first, plan, message, rng)
            cuts, target, shot = ECC_SHOTS.get((plan.stream, message.seq), (None, None, None))
            cuts = cuts or sample_split(rng, message, 3)
            packets = fragments_of(plan, message, cuts)
            for subseq, (send, port, packet, _) in enumerate(fragment_schedule(plan, message, packets, finish,
                                                                               spacing=150)):
                sends.append((send, port, packet, shot if subseq == target else None,
                              f"stream {plan.stream} seq {message.seq} subsequence {subseq}"))
    return sends


# Tests

@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_fragment_packings(dut):
    """Every packing, split inside a 16-bit sample, inside a BFP group and into one-byte fragments.

    Every strobe is checked against the model, the first of each frame on its cycle, and so is every
    counter."""
    env, first, faults, rng, arm, plans = await setup(dut, 71, PACKING_STREAMS)
    schedule, fragmented = packings_stimulus(plans, first, arm, rng)
    check_short_fragments(plans, schedule)
    cocotb.log.info(f"{fragmented} messages fragmented, {len(schedule)} frames")
    await env.send_at(schedule)
    await played(env, first, arm, 2)
    model = env.model()
    faults += await end_checks(env, model, [p.stream for p in plans], 2, irq_expected=0)
    reassembled = [model.reassembly_counters(p.stream)[0] for p in plans]
    if sum(reassembled) != fragmented:
        faults.append(f"model reassembled {reassembled}, the test sent {fragmented} fragmented messages")
    env.write_pcap("fragment_packings.pcap")
    report(env, faults)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_fragment_order(dut):
    """Fragments reversed, shuffled, interleaved with other messages and spread over both ports."""
    env, first, faults, rng, arm, plans = await setup(dut, 73, ORDER_STREAMS)
    schedule = order_stimulus(plans, first, arm, rng)
    check_short_fragments(plans, schedule)
    await env.send_at(schedule)
    await played(env, first, arm, 2)
    model = env.model()
    faults += await end_checks(env, model, [p.stream for p in plans], 2, irq_expected=0)
    ports = {j.port for j in model.reassembled(0)}
    if ports != {0, 1}:
        faults.append(f"stream 0 completed only on ports {sorted(ports)}")
    report(env, faults)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_fragment_loss(dut):
    """Fragment 0 lost, a middle fragment lost and duplicate fragments, with a short reassembly timeout.

    The entries of the lost messages time out and their positions are zero-filled. A copy of a fragment
    before completion is dropped alone, and one after completion makes an entry of its own that times out."""
    env, first, faults, rng, arm, plans = await setup(dut, 79, LOSS_STREAMS, timeout=TIMEOUT)
    await env.write(regs.IRQ_ENABLE, regs.IRQ_REASSEMBLY_DROP)
    schedule = loss_stimulus(plans, first, arm, rng)
    check_short_fragments(plans, schedule)
    await env.send_at(schedule)
    await env.drain()

    # zero-fill is exact from the last arrival's class to the gate of frame arm + 3
    await env.wait_radio(max(env.radio_cycle(), max(item[0] for item in schedule)) + 2 * CLASS_DELAY
                         + COUNTER_SLACK)
    zero_check = await zero_fill_faults(env, [p.stream for p in plans], quiet_end(first, plans, arm + 3))
    irq_line = str(dut.irq_o.value)
    await played(env, first, arm, 3)
    model = env.model()
    faults += zero_check(model)
    faults += await end_checks(env, model, [p.stream for p in plans], 3, irq_expected=regs.IRQ_REASSEMBLY_DROP)
    built = {s: model.reassembly_counters(s) for s in LOSS_COUNTS}
    if built != LOSS_COUNTS:
        faults.append(f"model counts {built}, the test was built for {LOSS_COUNTS}")
    if irq_line != "1":
        faults.append(f"irq_o {irq_line} with REASSEMBLY_DROP enabled after the timeouts")
    await env.write(regs.IRQ_STATUS, regs.IRQ_REASSEMBLY_DROP)
    await check_irq(env, faults, 0, regs.IRQ_REASSEMBLY_DROP, "REASSEMBLY_DROP cleared")
    report(env, faults)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_fragment_malformed(dut):
    """Lengths that disagree with fragment 0's count, too short and too long, a second E and a fragment above
    the last subsequence. Each entry is dropped whole and its positions are zero-filled."""
    env, first, faults, rng, arm, plans = await setup(dut, 83, MALFORMED_STREAMS)
    schedule = malformed_stimulus(plans, first, arm, rng)
    check_short_fragments(plans, schedule)
    await env.send_at(schedule)
    await played(env, first, arm, 2)
    model = env.model()
    faults += await end_checks(env, model, [p.stream for p in plans], 2, irq_expected=regs.IRQ_REASSEMBLY_DROP)
    drops = sorted((e.stream, e.seq, e.reason) for e in model.reassembly_events() if e.kind == "entry dropped")
    if drops != BROKEN_DROPS:
        faults.append(f"model drops {drops}, the test was built for {BROKEN_DROPS}")
    report(env, faults)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_fragment_stop(dut):
    """A stop while entries are in progress: they are dropped before the stop finishes, every cell comes back,
    and fragments after the stop are dropped alone because the stream is not running."""
    env, first, faults, rng, arm, plans = await setup(dut, 89, STOP_STREAMS)
    stream, other = STOPPED_STREAM, plans[1].stream
    schedule, held = stop_stimulus(plans, first, arm, rng)
    check_short_fragments(plans, schedule)
    cocotb.start_soon(env.send_at(schedule))
    await env.wait_radio(stop_time(first, arm))
    await env.stop(stream)
    await wait_stopped(env, stream, faults)
    await played(env, first, arm, 2)
    await env.wait_radio(max(env.radio_cycle(), env.stops[stream] + STOP_TIME + CLASS_DELAY + COUNTER_SLACK))
    model = env.model()
    faults += model.warnings
    faults += compare_outputs(env, model, other, 2)

    # strobes of the stopped stream before the stop carry their exact samples
    stopped = env.stops[stream]
    expected = [(s.cycle, s.i, s.q) for s in model.outputs(stream, 1) if s.cycle is not None and s.cycle < stopped]
    seen = [s for s in env.duc.samples[stream] if s[0] < stopped]
    if seen != expected:
        faults.append(f"stream {stream}: {len(seen)} strobes before the stop differ from the model's {len(expected)}")
    log_model(model)
    # how far playout has got when the stop comes decides how many stored messages it discards
    values, start, end = await read_stream_counters(env, stream)
    faults += counter_faults(model, stream, values, start, end, skip=(7, 8))
    low, high = model.stream_counter_bounds(stream, end)
    faults += bound_faults(f"stream {stream} zero-filled samples", values[7], low[7], high[7])
    faults += bound_faults(f"stream {stream} discards", values[8], low[8], high[8])
    values, start, end = await read_stream_counters(env, other)
    faults += counter_faults(model, other, values, start, end, skip=(7,))
    values, start, end = await read_reassembly_counters(env, [stream, other])
    faults += reassembly_faults(model, values, start, end)
    faults += await check_port_counters(env, model)
    counts = model.reassembly_counters(stream)
    if len(held) != HELD or counts[1:] != [HELD, HELD]:
        faults.append(f"model counts {counts} on stream {stream} with {len(held)} entries held at the stop, the "
                      f"test was built for {HELD}")
    free = await env.read(regs.FREE_CELLS)
    if free != regs.NUM_CELLS:
        faults.append(f"FREE_CELLS {free} after the stop and the last frame")
    status = await env.read(regs.IRQ_STATUS)
    if status != regs.IRQ_REASSEMBLY_DROP:
        faults.append(f"IRQ_STATUS {status:#x} after entries were dropped by a stop")
    report(env, faults)


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_reassembly_registers(dut):
    """Reset values and refusals of REASSEMBLY and REASSEMBLY_TIMEOUT, fragments with REASSEMBLY clear counted
    as fragmented, and fragments of a stream that is not running dropped alone."""
    env, first, faults = await bring_up(dut, P)
    rng = random.Random(97)
    resets = {regs.REASSEMBLY: 0, regs.REASSEMBLY_TIMEOUT: regs.REASSEMBLY_TIMEOUT_RESET}
    for addr, value in resets.items():
        seen = await env.read(addr)
        if seen != value:
            faults.append(f"reset value of {addr:#06x}: {seen:#x}, expected {value:#x}")
    for c in (regs.REASSEMBLED, regs.FRAGMENTS_DROPPED, regs.ENTRIES_DROPPED):
        await env.write(regs.stream_counter(0, c), 1, refused=True)

    # the timeout takes bits 23:0 and refuses anything below 1,024
    for value, refused, reads in ((1023, True, regs.REASSEMBLY_TIMEOUT_RESET), (1024, False, 1024),
                                  (0xFFFFFFFF, False, 0xFFFFFF), (0x1000000, True, 0xFFFFFF),
                                  (TIMEOUT, False, TIMEOUT)):
        await env.set_reassembly_timeout(value, refused=refused)
        seen = await env.read(regs.REASSEMBLY_TIMEOUT)
        if seen != reads:
            faults.append(f"REASSEMBLY_TIMEOUT reads {seen:#x} after writing {value:#x}, expected {reads:#x}")

    # REASSEMBLY clear: every fragment is counted as fragmented on its port
    arm = await env.frame_now() + 2
    await env.set_coefficients(0, [TAP])
    plan = StreamPlan(2, plain_config(PACK_16, arm), 0, 0x0F52, 4, 240)
    await program_stream(env, plan)
    await env.set_eaxc(1, 4, plan.eaxc_id, plan.stream)
    messages = sized_messages(plan, [arm], rng, [plan.size])
    schedule = []
    for message in messages[:3]:
        finish = finish_time(first, plan, message, rng)
        packets = fragments_of(plan, message, sample_split(rng, message, 3))
        schedule += fragment_schedule(plan, message, packets, finish, ports={0: 0, 1: 1, 2: 0})
    check_short_fragments([plan], schedule)
    await env.send_at(schedule)
    await env.drain()

    # REASSEMBLY is refused while the stream runs, and taken once it has stopped
    await env.set_reassembly(True, refused=True)
    if await env.read(regs.REASSEMBLY) != 0:
        faults.append("REASSEMBLY set by a write while stream 2 runs")
    await env.stop(plan.stream)
    await wait_stopped(env, plan.stream, faults)
    await env.set_reassembly(True)
    await env.write(regs.REASSEMBLY, 0xFFFFFFFF)
    if await env.read(regs.REASSEMBLY) != 1:
        faults.append("REASSEMBLY does not read 1 after writing all ones")

    # fragments of the stopped stream are accepted by the parser and dropped alone
    for message in messages[3:5]:
        for packet in fragments_of(plan, message, sample_split(rng, message, 2)):
            env.send(message.seq % 2, packet)
            await env.drain(100)
    await env.drain()
    await env.wait_radio(env.radio_cycle() + CLASS_DELAY + COUNTER_SLACK)
    model = env.model()
    faults += model.warnings
    for port, counts in ((0, (6, 2)), (1, (3, 2))):
        outcomes = model.port_counters(port)
        if (outcomes[RX_FRAGMENTED], outcomes[RX_ACCEPTED]) != counts:
            faults.append(f"model counts port {port} outcomes {outcomes[:7]}, the test was built for {counts[0]} "
                          f"fragmented and {counts[1]} accepted")
    faults += await check_port_counters(env, model)
    values, start, end = await read_reassembly_counters(env, [plan.stream])
    faults += reassembly_faults(model, values, start, end)
    if model.reassembly_counters(plan.stream) != [0, 4, 0]:
        faults.append(f"model counts {model.reassembly_counters(plan.stream)}, the test was built for [0, 4, 0]")
    if await env.read(regs.IRQ_STATUS) & regs.IRQ_REASSEMBLY_DROP:
        faults.append("REASSEMBLY_DROP set with no entry dropped")
    await env.set_reassembly(False)
    if await env.read(regs.REASSEMBLY) != 0:
        faults.append("REASSEMBLY does not read 0 after writing 0")
    report(env, faults)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_fragment_ecc(dut):
    """Double errors injected into the last cell of a fragment: the samples of the poisoned word are zeroed and
    counted, and a word past the fragment's last byte is counted but zeroes nothing."""
    env, first, faults, rng, arm, plans = await setup(dut, 101, ECC_STREAMS)
    injector = Injector(env, faults)
    sends = ecc_stimulus(plans, first, arm, rng)
    check_short_fragments(plans, sends)
    items = []
    for send, port, packet, shot, where in sends:
        data = bytes(packet)
        if shot is None:
            action = (lambda p, d: lambda: _send(env, p, d))(port, data)
        else:
            action = (lambda p, s, d, w: lambda: injector.fire(p, s, d, w))(port, shot, data, where)
        items.append((send, len(items), at(env, send, action)))
    await run_schedule(items)
    await played(env, first, arm, 2)
    model = model_with(env, injector.injections)
    faults += injector.check(model)
    faults += (await ecc_read_faults(env, model, [p.stream for p in plans], "after both frames", now=False))[0]
    faults += await end_checks(env, model, [p.stream for p in plans], 2, irq_expected=0,
                               other_irq=regs.IRQ_UNCORRECTABLE)
    zeroed = [model.ecc_zeroed_bounds(p.stream)[0] for p in plans]
    if 0 in zeroed:
        faults.append(f"model zeroes {zeroed} samples on streams 0 and 1, the test was built to zero some on both")
    report(env, faults)
