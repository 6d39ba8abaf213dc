# Message plans, schedules and result checks shared by the top-level tests

from dataclasses import dataclass, field

import cocotb

from ecpri import GROUP, MANTISSA_BITS, PACK_16, IqMessage
from frames import iq_packet
from playout import GATE_GUARD, StreamConfig
from resampler import design_taps, prefix_delay

US = 491.52
EARLY = 49152
LATE = 12288
COUNTER_SLACK = 512


@dataclass
class StreamPlan:
    stream: int
    cfg: StreamConfig
    port: int
    eaxc_id: int
    entry: int
    size: int
    vlan: int = None
    amplitude: int = 12000
    messages: list = field(default_factory=list)


def random_samples(rng, packing, count, amplitude):
    """Samples for one message: (mantissas or values, shifts)."""
    if packing == PACK_16:
        return [(rng.randint(-amplitude, amplitude), rng.randint(-amplitude, amplitude)) for _ in range(count)], None
    width = MANTISSA_BITS[packing]
    top = 1 << (width - 1)
    limit = 16 - width
    shifts = []
    for _ in range(count // GROUP):
        shift = limit
        while shift > 0 and (top << shift) > amplitude:
            shift -= 1
        shifts.append(rng.randint(max(0, shift - 2), shift))
    mantissas = [(rng.randrange(-top, top), rng.randrange(-top, top)) for _ in range(count)]
    return mantissas, shifts


def build_messages(plan, frames, rng, period, first_seq=0):
    """Messages covering the given frames in order, numbered from first_seq."""
    n_in = plan.cfg.n_in(period)
    out = []
    seq = first_seq
    for frame in frames:
        index = 0
        while index < n_in:
            count = min(plan.size, n_in - index)
            samples, shifts = random_samples(rng, plan.cfg.packing, count, plan.amplitude)
            out.append(IqMessage(plan.eaxc_id, seq & 0xFF, frame & 0xFFFF, index, count, plan.cfg.packing,
                                 samples, shifts))
            seq += 1
            index += count
    return out


def air(first_pulse, period, cfg, frame, index):
    return first_pulse + frame * period + index * cfg.cps + cfg.ta


def gate(first_pulse, period, cfg, frame, index):
    return air(first_pulse, period, cfg, frame, index) - cfg.late + GATE_GUARD


def packet_of(plan, message):
    return iq_packet(message, vlan=plan.vlan)


async def program_stream(env, plan):
    await env.set_eaxc(plan.port, plan.entry, plan.eaxc_id, plan.stream)
    await env.configure(plan.stream, plan.cfg)
    await env.enable(plan.stream, plan.cfg)


def compare_outputs(env, model, stream, frames):
    """Strobes of `frames` frames from the arm frame on against the model. Returns a list of faults."""
    expected = model.outputs(stream, frames)
    got = env.duc.samples[stream]
    faults = []
    if not got:
        return [f"stream {stream}: no strobe seen, expected {len(expected)}"]
    if len(got) < len(expected):
        faults.append(f"stream {stream}: {len(got)} strobes seen, expected at least {len(expected)}")
    cfg = model.configs[stream]
    n_out = cfg.n_out(model.timebase.period)
    mismatches = 0
    for k, (want, seen) in enumerate(zip(expected, got)):
        if want.cycle != seen[0] or want.i != seen[1] or want.q != seen[2]:
            mismatches += 1
            if mismatches <= 5:
                faults.append(f"stream {stream} frame {k // n_out} sample {k % n_out}: expected cycle {want.cycle} "
                              f"({want.i}, {want.q}), seen cycle {seen[0]} ({seen[1]}, {seen[2]})")
    if mismatches > 5:
        faults.append(f"stream {stream}: {mismatches} mismatching strobes in all")
    nonzero = sum(1 for want in expected if want.i or want.q)
    cocotb.log.info(f"stream {stream}: {min(len(got), len(expected))} strobes compared, {mismatches} differ, "
                    f"{nonzero} expected nonzero")
    for rel in range(frames):
        k = rel * n_out
        if k < len(got) and got[k][0] != expected[k].cycle:
            faults.append(f"stream {stream} frame +{rel}: first sample at cycle {got[k][0]}, "
                          f"expected {expected[k].cycle} (deviation {got[k][0] - expected[k].cycle})")
    return faults


def check_strobes(env, model, stream, frames):
    """Strobes of `frames` frames from the arm frame on against the model.

    A strobe must fall on its model cycle and carry the model's sample, or (0, 0) where the model allows a
    last-guard zero. Returns the faults, the zeros seen in each of the model's guard spans, the
    guard-allowed strobes whose own sample is (0, 0) and the expected strobes."""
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


async def read_stream_counters(env, stream):
    """Reads counters 0 to 11 and the radio cycles the reads spanned."""
    start = env.radio_cycle()
    values = await env.stream_counters(stream)
    return values, start, env.radio_cycle()


def counter_faults(model, stream, values, start, end, skip=()):
    """Each counter read between start and end must lie between what the model has certainly counted by start
    and what it may have counted by end. The test reads where both agree."""
    low = model.stream_counters(stream, start - COUNTER_SLACK, latest=True)
    high = model.stream_counters(stream, end)
    faults = []
    for c in range(12):
        if c in skip:
            continue
        if low[c] != high[c]:
            faults.append(f"stream {stream} counter {c}: test reads while it may move ({low[c]}..{high[c]})")
        elif values[c] != low[c]:
            faults.append(f"stream {stream} counter {c}: expected {low[c]}, read {values[c]}")
    return faults


async def check_port_counters(env, model):
    faults = []
    for port in range(2):
        values = await env.port_counters(port)
        expected = model.port_counters(port)[:7]
        if values != expected:
            faults.append(f"port {port} outcome counters: expected {expected}, read {values}")
    return faults


def lead_choice(rng, cfg, margin=2000):
    return rng.randint(cfg.late + margin, cfg.early - margin)



# Streams that switch

def frame_configs(cfg, switches, frames):
    """Configuration of each of `frames` (in order), with switches given as {frame S: pending}."""
    configs = {}
    for frame in frames:
        if frame in switches:
            cfg = switches[frame].applied_to(cfg)
        configs[frame] = cfg
    return configs


def build_switch_messages(plan, configs, rng, period, first_seq=0):
    """Messages covering the frames of `configs` in order, each frame cut by the rate of its own configuration."""
    out = []
    seq = first_seq
    for frame, cfg in configs.items():
        n_in = cfg.n_in(period)
        index = 0
        while index < n_in:
            count = min(plan.size, n_in - index)
            samples, shifts = random_samples(rng, plan.cfg.packing, count, plan.amplitude)
            out.append(IqMessage(plan.eaxc_id, seq & 0xFF, frame & 0xFFFF, index, count, plan.cfg.packing,
                                 samples, shifts))
            seq += 1
            index += count
    return out


def switch_schedule(plan, messages, configs, epochs, rng, lead, jitter, leads=None, skip=()):
    """(send cycle, port, packet, bad_fcs) per message, `lead` cycles ahead of its air time at its own frame's
    rate on the pulses actually driven. `leads` gives a fixed lead, without jitter, by sequence number."""
    out = []
    for message in messages:
        if message.seq in skip:
            continue
        cfg = configs[message.frame]
        air_time = epochs[message.frame] + message.index * cfg.cps + cfg.ta
        if leads and message.seq in leads:
            chosen = leads[message.seq]
        else:
            chosen = lead + rng.randint(-jitter, jitter)
        out.append((air_time - chosen, plan.port, packet_of(plan, message), False))
    return out


def output_delay(L, M, count, pad=0):
    """Delay of a lowpass of `count` taps after `pad` zero taps at L/M, in output samples."""
    return (prefix_delay(L, M) + pad + (count - 1) / 2) / M


def matched_taps(L, M, count, delay):
    """Lowpass for L/M behind as many zero taps as bring its delay closest to `delay` output samples."""
    pad = round(delay * M - prefix_delay(L, M) - (count - 1) / 2)
    pad = max(0, min(pad, 48 - count))
    return [0] * pad + design_taps(L, M, count)
