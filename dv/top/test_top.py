import os
import random
import sys

# Import the heavy libraries with cocotb's assertion rewriting switched off, which otherwise rewrites
# every module they pull in and adds seconds to each run.
_rewriters = [hook for hook in sys.meta_path if type(hook).__name__ == "AssertionRewritingHook"]
for _hook in _rewriters:
    sys.meta_path.remove(_hook)
import numpy as np  # noqa: E402
import py3gpp  # noqa: E402, F401
import scapy.all  # noqa: E402, F401
import scipy.signal  # noqa: E402, F401
sys.meta_path[:0] = _rewriters

import cocotb  # noqa: E402
from cocotb.triggers import Timer  # noqa: E402

import regs
from ecpri import PACK_16, PACK_BFP9, PACK_BFP12, IqMessage
from env import PKT_PERIOD_PS, BbyEnv
from frames import iq_packet, other_packet
from mac import READY_EDGES
from playout import CLASS_DELAY, LATE_MIN, StreamConfig
from resampler import CPS, D_ALIGN, design_taps, output_offset, prefix_delay
from stimulus import (COUNTER_SLACK, EARLY, LATE, US, StreamPlan, air, build_messages, check_port_counters,
                      compare_outputs, counter_faults, gate, lead_choice, packet_of, program_stream,
                      read_stream_counters)

P = 13440
TIMEOUT_US = 2000
READ_CYCLES = 256


async def bring_up(dut, period=P):
    env = BbyEnv(dut, period)
    await env.start()
    faults = []
    ident = await env.read(regs.ID)
    if ident != regs.ID_VALUE:
        faults.append(f"ID {ident:#x}")
    await env.set_period(period)
    first = await env.start_pulses(lead_cycles=400)
    await env.wait_radio(first + 300)
    now = await env.frame_now()
    if now != 0:
        faults.append(f"FRAME_NOW {now:#x} after the first pulse, expected 0")
    return env, first, faults


def schedule_plan(plan, messages, first, period, rng, lead=None, skip=(), late=(), leads=None):
    """(send cycle, port, packet, bad_fcs) for each message; lead in radio cycles ahead of its air time."""
    schedule = []
    for message in messages:
        if message.seq in skip:
            continue
        if message.seq in late:
            chosen = plan.cfg.late - 2500
        elif leads and message.seq in leads:
            chosen = leads[message.seq]
        else:
            chosen = lead if lead is not None else lead_choice(rng, plan.cfg)
        send = air(first, period, plan.cfg, message.frame, message.index) - chosen
        schedule.append((send, plan.port, packet_of(plan, message), False))
    return schedule


def end_of_frames(first, period, cfg, frames_after_arm):
    return first + (cfg.arm + frames_after_arm) * period + cfg.ta + D_ALIGN + 200


def log_model(model):
    for stream in sorted(model.streams):
        cocotb.log.info(f"model stream {stream}: counters {model.stream_counters(stream)}")
    for port in range(2):
        cocotb.log.info(f"model port {port}: outcomes {model.port_counters(port)[:7]}")


def report(env, faults):
    faults = list(faults) + env.errors()
    assert not faults, "\n".join(faults[:40])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_registers(dut):
    """Reset values, refused accesses and the enable checks."""
    env = BbyEnv(dut, P)
    await env.start()
    faults = []
    resets = {regs.ID: regs.ID_VALUE, regs.FRAME_PERIOD: regs.RESET_PERIOD, regs.FRAME_LOAD: 0,
              regs.FRAME_NOW: 0xFFFF, regs.STATUS: 0, regs.FREE_CELLS: regs.NUM_CELLS, regs.HIGH_WATER: 0,
              regs.IRQ_STATUS: 0, regs.IRQ_ENABLE: 0, regs.STREAM_STOPPED: 0xFF,
              regs.stream_reg(3, regs.CFG): 0x110, regs.stream_reg(3, regs.GAIN): 0x20000,
              regs.stream_reg(3, regs.STREAM_STATUS): 1, regs.eaxc_entry(1, 15): 0, regs.tap(7, 47): 0}
    for addr, value in resets.items():
        seen = await env.read(addr)
        if seen != value:
            faults.append(f"reset value of {addr:#06x}: {seen:#x}, expected {value:#x}")

    # refused accesses change nothing
    await env.write(regs.ID, 0, refused=True)
    await env.write(regs.FRAME_NOW, 5, refused=True)
    await env.write(regs.stream_counter(0, 0), 5, refused=True)
    await env.write(0x0048, 5, refused=True)
    if await env.read(0x0048, refused=True) != 0:
        faults.append("unmapped read returned data")
    await env.write(regs.stream_reg(2, regs.TIMING_ADVANCE), 0x1234, strobe=0x7, refused=True)
    if await env.read(regs.stream_reg(2, regs.TIMING_ADVANCE)) != 0:
        faults.append("partial-strobe write changed TIMING_ADVANCE")
    await env.write(regs.FRAME_PERIOD, 1023, refused=True)

    # enable checks, each on an otherwise valid stream 1
    await env.set_period(P)
    first = await env.start_pulses(lead_cycles=300)
    await env.wait_radio(first + 300)
    taps = design_taps(2, 3, 24)
    await env.set_coefficients(0, taps)
    good = StreamConfig(rate=1, packing=PACK_16, L=2, M=3, coef_set=0, early=EARLY, late=LATE, ta=500, arm=3)
    bad = [
        dict(L=0), dict(M=9), dict(L=4, M=6), dict(rate=3), dict(packing=3), dict(coef_set=1),
        dict(L=8, M=1, rate=0), dict(late=LATE_MIN - 1), dict(early=LATE, late=LATE),
        dict(ta=P - D_ALIGN), dict(arm=1), dict(arm=0x8001),
    ]
    for change in bad:
        cfg = StreamConfig(**{**good.__dict__, **change})
        await env.configure(1, cfg)
        await env.write(regs.stream_reg(1, regs.ENABLE), 1, refused=True)
    await env.configure(1, good)
    await env.enable(1, good)
    await env.write(regs.stream_reg(1, regs.CFG), good.cfg_word(), refused=True)
    await env.write(regs.tap(0, 3), 5, refused=True)
    await env.write(regs.FRAME_PERIOD, P * 2, refused=True)
    await env.write(regs.FRAME_LOAD, 9, refused=True)
    await env.write(regs.stream_reg(1, regs.ENABLE), 1, refused=True)
    if await env.read(regs.STREAM_STOPPED) != 0xFD:
        faults.append("STREAM_STOPPED does not show stream 1 running")
    await env.stop(1)
    for _ in range(100):
        if await env.read(regs.STREAM_STOPPED) == 0xFF:
            break
        await Timer(200, "ns")
    else:
        faults.append("stream 1 did not stop within 20 us")
    await env.write(regs.tap(0, 3), 5)

    # block rates: four streams at 122.88 Msps with M = 1 fill the engine, a fifth is refused
    full = StreamConfig(rate=0, packing=PACK_16, L=1, M=1, coef_set=0, early=EARLY, late=LATE, ta=500, arm=4)
    for stream in (2, 3, 4, 5, 6):
        await env.configure(stream, full)
        await env.write(regs.stream_reg(stream, regs.ENABLE), 1, refused=stream == 6)
    for stream in (2, 3, 4, 5):
        await env.write(regs.stream_reg(stream, regs.ENABLE), 0)
    await Timer(20, "us")
    if await env.read(regs.STREAM_STOPPED) != 0xFF:
        faults.append("streams 2 to 5 did not stop within 20 us")

    # P must be a multiple of cps x M once the new period is in force
    await env.write(regs.FRAME_PERIOD, P + 4)
    # FRAME_LOAD is refused while the period is on its way to the radio side
    for _ in range(100):
        if await env.read(regs.STATUS) & 2 == 0:
            break
    else:
        faults.append("STATUS.UPDATE still set 100 reads after a FRAME_PERIOD write")
    refusals = len(env.apb_errors)
    await env.write(regs.FRAME_LOAD, 0xFFFE)
    if len(env.apb_errors) > refusals:
        state = [await env.read(regs.STATUS), await env.read(regs.STREAM_STOPPED)]
        state += [await env.read(regs.stream_reg(s, regs.STREAM_STATUS)) for s in range(8)]
        faults.append(f"FRAME_LOAD refused with STATUS, STREAM_STOPPED and stream STATUS {[hex(v) for v in state]}")
    await env.wait_radio(env.timing.next_pulse(env.radio_cycle()) + 300)
    now = await env.frame_now()
    if now != 0xFFFE:
        faults.append(f"FRAME_NOW {now:#x} after a pulse with 0xFFFE loaded")
    await env.configure(1, StreamConfig(**{**good.__dict__, "arm": (now + 2) & 0xFFFF}))
    await env.write(regs.stream_reg(1, regs.ENABLE), 1, refused=True)

    await env.write(regs.HIGH_WATER, 0)
    if await env.read(regs.HIGH_WATER) != 0:
        faults.append("HIGH_WATER not cleared by a write")
    report(env, faults)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_bring_up(dut):
    """Stream 3, 122.88 Msps, BFP9, 3/2 on set 2; zeros until the first on-time message.

    The frame period comes from BBY_FRAME_PERIOD (default 13,440, window 25 to 100 us). The window, leads,
    jitter, timing advance and message size shrink with the late limit, which follows the period down to
    LATE_MIN + 256, so a short period gives a short run of the same shape."""
    period = int(os.environ.get("BBY_FRAME_PERIOD", P))
    # a multiple of cps x M that also splits into whole BFP groups
    assert period >= 1024 and period % 48 == 0 and period < 1 << 24, f"BBY_FRAME_PERIOD {period} not usable"
    env, first, faults = await bring_up(dut, period)
    rng = random.Random(3)
    late = max(LATE * period // P, LATE_MIN + 256)
    scale = late / LATE
    lead = round(50 * US * scale)
    jitter = round(2000 * scale)
    late_lead = late - round(2500 * scale)
    ta = round(700 * scale)
    size = 12 * max(1, round(20 * scale))
    await env.set_coefficients(2, design_taps(3, 2, 48))
    await env.set_eaxc(0, 2, 0x0A03, 7, valid=False)

    # arm far enough ahead that the first message sent comes after the enable
    now = await env.frame_now()
    ready = env.radio_cycle() + 500
    earliest = max(lead + jitter - 5 * size * CPS[0], late_lead) - ta
    arm = max(now + 2, -(-(ready + earliest - first) // period))
    cfg = StreamConfig(rate=0, packing=PACK_BFP9, L=3, M=2, coef_set=2, K=4, early=round(EARLY * scale), late=late,
                       ta=ta, arm=arm)
    plan = StreamPlan(3, cfg, 0, 0x0A03, 5, size)
    await program_stream(env, plan)

    # seq 0 comes late, seq 1 to 4 never come, the rest arrive about 50 us (scaled) ahead
    frames = [cfg.arm, cfg.arm + 1, cfg.arm + 2]
    messages = build_messages(plan, frames, rng, period)
    leads = {m.seq: lead + rng.randint(-jitter, jitter) for m in messages}
    leads[0] = late_lead
    schedule = schedule_plan(plan, messages, first, period, rng, skip={1, 2, 3, 4}, leads=leads)
    cocotb.start_soon(env.send_at(schedule))

    # ToD of the latest pulse
    pulse = env.timing.next_pulse(env.radio_cycle())
    await env.wait_radio(pulse + 500)
    sec, nsec = env.timing.tod_at(pulse)
    tod = (await env.read(regs.TOD_SEC_LO), await env.read(regs.TOD_SEC_HI), await env.read(regs.TOD_NSEC))
    if tod != (sec & 0xFFFFFFFF, sec >> 32, nsec):
        faults.append(f"ToD registers {tod}, expected {(sec & 0xFFFFFFFF, sec >> 32, nsec)}")

    # counters once the leading zeros are certainly decided and every arrival is classed, and before the
    # gate of the trailing zeros
    need = max(cfg.K, -(-((5 * size - 1) * cfg.L + prefix_delay(cfg.L, cfg.M)) // cfg.M))
    rel, k = divmod(need - cfg.K, cfg.n_out(period))
    decided = first + (arm + rel) * period + ta + D_ALIGN + output_offset(k, cfg.L, cfg.M, cfg.cps)
    classed = max(item[0] for item in schedule) + 2 * CLASS_DELAY
    quiet = max(decided, classed) + COUNTER_SLACK
    trailing = gate(first, period, cfg, cfg.arm + 3, 0)
    assert trailing - quiet >= READ_CYCLES, f"period {period} leaves {trailing - quiet} cycles to read the counters"
    await env.wait_radio((quiet + trailing - READ_CYCLES) // 2)
    values, start, end = await read_stream_counters(env, 3)
    cocotb.log.info(f"counters read from cycle {start} to {end}, quiet from {quiet} to {trailing}")
    if await env.read(regs.STREAM_STOPPED) != 0xF7:
        faults.append("STREAM_STOPPED does not show stream 3 running")

    await env.wait_radio(end_of_frames(first, period, cfg, 3))
    model = env.model()
    faults += model.warnings
    faults += compare_outputs(env, model, 3, 3)
    log_model(model)
    faults += counter_faults(model, 3, values, start, end)
    faults += await check_port_counters(env, model)
    for s in range(8):
        if s != 3 and env.duc.samples[s]:
            faults.append(f"stream {s} strobed {len(env.duc.samples[s])} times")
    free = await env.read(regs.FREE_CELLS)
    if free != regs.NUM_CELLS:
        faults.append(f"FREE_CELLS {free} after every message played out")
    if await env.read(regs.HIGH_WATER) == 0:
        faults.append("HIGH_WATER stayed 0")
    irq = await env.read(regs.IRQ_STATUS)
    if irq:
        faults.append(f"IRQ_STATUS {irq:#x}")
    env.write_pcap("bring_up.pcap")
    report(env, faults)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_streams(dut):
    """Three streams on both ports: packings, rates, ratios, loss, reorder, late, passed, duplicate, outcomes."""
    env, first, faults = await bring_up(dut)
    rng = random.Random(11)
    arm = await env.frame_now() + 2
    sets = {0: (4, 5), 1: (3, 4), 3: (8, 3)}
    for coef_set, (L, M) in sets.items():
        await env.set_coefficients(coef_set, design_taps(L, M, 48 if coef_set != 3 else 40))
    plans = [
        StreamPlan(0, StreamConfig(rate=0, packing=PACK_16, L=4, M=5, coef_set=0, K=2, early=EARLY, late=LATE,
                                   ta=300, arm=arm), 0, 0x0100, 0, 320),
        StreamPlan(1, StreamConfig(rate=1, packing=PACK_BFP12, L=3, M=4, coef_set=1, K=0, early=EARLY, late=LATE,
                                   ta=1500, arm=arm), 1, 0x0101, 3, 240, vlan=7),
        StreamPlan(5, StreamConfig(rate=2, packing=PACK_BFP9, L=8, M=3, coef_set=3, K=9, early=EARLY, late=LATE,
                                   ta=64, arm=arm, gain=0x30000), 1, 0x0105, 0, 120, amplitude=40000),
    ]
    for plan in plans:
        await program_stream(env, plan)
    await env.set_eaxc(0, 1, 0x0105, 5)
    await env.set_eaxc(1, 6, 0x0100, 0)
    await env.write(regs.IRQ_ENABLE, regs.IRQ_SATURATION)

    schedule = []
    frames = [arm, arm + 1]
    all_messages = {}
    for plan in plans:
        messages = build_messages(plan, frames, rng, P)
        all_messages[plan.stream] = messages
        lead = int(45 * US)
        leads = {m.seq: lead + rng.randint(-1500, 1500) for m in messages}
        skip, late = set(), set()
        if plan.stream == 0:
            skip = {4}
        if plan.stream == 1:
            leads[6] = lead + 6000
            leads[5] = lead - 6000
        if plan.stream == 5:
            late = {2}
        schedule += schedule_plan(plan, messages, first, P, rng, skip=skip, late=late, leads=leads)

    # stream 0: a copy of seq 10 on port 1, and a seq 40 that overlaps seq 15
    s0 = plans[0]
    copy = all_messages[0][10]
    schedule.append((air(first, P, s0.cfg, copy.frame, copy.index) - int(40 * US), 1, iq_packet(copy), False))
    passed = all_messages[0][15]
    overlap = IqMessage(0x0100, 30, passed.frame, passed.index + 160, 320, PACK_16, passed.samples)
    # seq 30 lies past the stream's last message, so it is stored and only found passed at the end
    schedule.append((air(first, P, s0.cfg, passed.frame, passed.index) - int(30 * US), 0, iq_packet(overlap), False))
    # stream 5: one early and one misplaced message
    s5 = plans[2]
    early = all_messages[5][12]
    schedule.append((air(first, P, s5.cfg, early.frame, early.index) - EARLY - 3000, 1, packet_of(s5, early), False))
    wrong = IqMessage(0x0105, 200, arm + 1, 780, 120, PACK_BFP9, early.samples, early.shifts)
    schedule.append((air(first, P, s5.cfg, arm + 1, 600) - int(40 * US), 0, iq_packet(wrong), False))

    # parser outcomes on both ports
    base = env.radio_cycle() + 3000
    sample = all_messages[0][0]
    odd = [
        (0, iq_packet(sample), True),
        (1, other_packet(80), False),
        (0, iq_packet(IqMessage(**{**sample.__dict__, "revision": 2})), False),
        (1, iq_packet(IqMessage(**{**sample.__dict__, "e_bit": 0})), False),
        (0, iq_packet(IqMessage(**{**sample.__dict__, "pc_id": 0x0777})), False),
        (1, iq_packet(IqMessage(**{**sample.__dict__, "packing": PACK_BFP9, "layout": PACK_16})), False),
        (1, iq_packet(sample, vlan=5), True),
    ]
    for k, (port, packet, bad) in enumerate(odd):
        schedule.append((base + 400 * k, port, packet, bad))
    cocotb.start_soon(env.send_at(schedule))

    # every zero run and class so far is settled here, and the trailing zeros have not begun
    await env.wait_radio(first + arm * P + 9000)
    reads = {}
    for plan in plans:
        reads[plan.stream] = await read_stream_counters(env, plan.stream)
    await env.wait_radio(end_of_frames(first, P, s0.cfg, 2) + 2000)
    model = env.model()
    faults += model.warnings
    for plan in plans:
        faults += compare_outputs(env, model, plan.stream, 2)
    log_model(model)
    # saturations go on through the data, so counter 10 is checked in the final read
    for stream, (values, start, end) in reads.items():
        faults += counter_faults(model, stream, values, start, end, skip=(10,))
    for plan in plans:
        # the filter tail of the last data reaches into the next frame, which may saturate too
        model.outputs(plan.stream, 3)
        values, start, end = await read_stream_counters(env, plan.stream)
        faults += counter_faults(model, plan.stream, values, start, end, skip=(7,))
    faults += await check_port_counters(env, model)
    expected_irq = regs.IRQ_SATURATION if any(model.saturations.get(p.stream) for p in plans) else 0
    irq = await env.read(regs.IRQ_STATUS)
    if irq != expected_irq:
        faults.append(f"IRQ_STATUS {irq:#x}, expected {expected_irq:#x}")
    if int(dut.irq_o.value) != int(expected_irq != 0):
        faults.append(f"irq_o is {dut.irq_o.value} with SATURATION enabled and IRQ_STATUS {irq:#x}")
    env.write_pcap("streams.pcap")
    report(env, faults)


def mutate(rng, message, kind):
    fields = dict(message.__dict__)
    if kind == "revision":
        fields["revision"] = rng.choice([0, 2, 15])
    elif kind == "type":
        fields["msg_type"] = rng.choice([1, 2, 5])
    elif kind == "size":
        fields["size"] = 20 + len(message.sample_bytes()) + rng.choice([-4, -1, 1, 8])
    elif kind == "fragment":
        fields["e_bit"], fields["subseq"] = rng.choice([(0, 0), (1, 3), (0, 5)])
    elif kind == "eaxc":
        fields["pc_id"] = 0x0F00 + rng.randrange(256)
    elif kind == "index":
        fields["index"] = message.index | 0x01000000
    return IqMessage(**fields)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
@cocotb.parametrize(seed=[101, 202])
async def test_random_traffic(dut, seed):
    """Line-rate bursts with bad-FCS and malformed frames on both ports, on fixed seeds."""
    env, first, faults = await bring_up(dut)
    rng = random.Random(seed)
    arm = await env.frame_now() + 2
    await env.set_coefficients(4, design_taps(5, 4, 36))
    await env.set_coefficients(5, design_taps(2, 1, 30))
    plans = [
        StreamPlan(2, StreamConfig(rate=0, packing=PACK_BFP12, L=5, M=4, coef_set=4, K=1, early=EARLY, late=LATE,
                                   ta=900, arm=arm), 0, 0x0202, 4, 180),
        StreamPlan(6, StreamConfig(rate=1, packing=PACK_16, L=2, M=1, coef_set=5, K=0, early=EARLY, late=LATE,
                                   ta=200, arm=arm), 1, 0x0206, 9, 300),
    ]
    for plan in plans:
        await program_stream(env, plan)
        await env.set_eaxc(1 - plan.port, plan.entry + 1, plan.eaxc_id, plan.stream)

    # messages leave in bursts of four that share one send time
    schedule = []
    for plan in plans:
        messages = build_messages(plan, [arm, arm + 1], rng, P, first_seq=seed)
        span = 4 * plan.size * plan.cfg.cps
        for k in range(0, len(messages), 4):
            lead = rng.randint(plan.cfg.late + 3000, plan.cfg.early - 3000 - span)
            head = messages[k]
            send = air(first, P, plan.cfg, head.frame, head.index) - lead
            for message in messages[k:k + 4]:
                port = plan.port if rng.random() < 0.8 else 1 - plan.port
                schedule.append((send, port, packet_of(plan, message), False))

    # frames with every kind of fault, spread over the run
    noise_start = env.radio_cycle() + 1000
    noise_end = first + (arm + 2) * P
    kinds = ["fcs", "truncate", "ethertype", "revision", "type", "size", "fragment", "eaxc", "index", "long", "runt",
             "padding"]
    for _ in range(60):
        plan = rng.choice(plans)
        base = build_messages(plan, [arm], rng, P)[0]
        kind = rng.choice(kinds)
        packet = bytes(packet_of(plan, base))
        bad = False
        if kind == "fcs":
            bad = True
        elif kind == "truncate":
            packet = packet[:rng.randint(20, len(packet) - 1)]
        elif kind == "ethertype":
            packet = packet[:12] + bytes([0x08, 0x00]) + packet[14:]
        elif kind == "long":
            packet = packet + bytes(rng.randrange(256) for _ in range(1520 - len(packet)))
        elif kind == "runt":
            packet = packet[:rng.randint(1, 13)]
        elif kind == "padding":
            packet = packet + bytes(rng.randint(1, 30))
        else:
            packet = bytes(packet_of(plan, mutate(rng, base, kind)))
        schedule.append((rng.randint(noise_start, noise_end), rng.randrange(2), packet, bad))

    # a line-rate burst of other traffic on both ports at once
    burst_at = rng.randint(noise_start, noise_end)
    for port in range(2):
        for _ in range(10):
            schedule.append((burst_at, port, other_packet(rng.randint(60, 1514), 0x88F7, rng.randrange(256)), False))
    cocotb.start_soon(env.send_at(schedule))

    await env.wait_radio(end_of_frames(first, P, plans[0].cfg, 2) + 2000)
    model = env.model()
    faults += model.warnings
    for plan in plans:
        faults += compare_outputs(env, model, plan.stream, 2)
    log_model(model)
    faults += await check_port_counters(env, model)
    for plan in plans:
        values, start, end = await read_stream_counters(env, plan.stream)
        # zero fill goes on after the last message, so counter 7 moves while it is read
        faults += counter_faults(model, plan.stream, values, start, end, skip=(7,))
    env.write_pcap(f"random_{seed}.pcap")
    report(env, faults)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_resets(dut):
    """A reset of each domain alone in mid-traffic, then an APB access and a frame in the first cycle after."""
    env, first, faults = await bring_up(dut)
    rng = random.Random(7)
    arm = await env.frame_now() + 2
    await env.set_coefficients(1, design_taps(1, 2, 32))
    cfg = StreamConfig(rate=0, packing=PACK_16, L=1, M=2, coef_set=1, early=EARLY, late=LATE, ta=100, arm=arm)
    plan = StreamPlan(4, cfg, 0, 0x0404, 0, 240)
    await program_stream(env, plan)
    messages = build_messages(plan, [arm, arm + 1], rng, P)
    sender = cocotb.start_soon(env.send_at(schedule_plan(plan, messages, first, P, rng, lead=int(40 * US))))

    # radio reset in the middle of the arm frame; the pulses stop with it
    await env.wait_radio(first + arm * P + P // 2)
    await env.write(regs.IRQ_ENABLE, regs.IRQ_RADIO_RESET)
    env.timing.stop()
    _, reset_end = await env.reset_radio(12)
    env.macs[0].send_first(iq_packet(IqMessage(0x0404, 99, arm + 1, 0, 8, PACK_16, [(1, 1)] * 8)))
    ident = await env.read(regs.ID)
    if ident != regs.ID_VALUE:
        faults.append(f"ID read {ident:#x} in the first cycle after the radio reset")
    sender.cancel()
    await env.clocks(200)
    if await env.read(regs.IRQ_STATUS) & regs.IRQ_RADIO_RESET == 0:
        faults.append("RADIO_RESET status not set")
    if dut.irq_o.value != 1:
        faults.append("irq_o low with RADIO_RESET enabled and set")
    for _ in range(200):
        if await env.read(regs.STREAM_STOPPED) == 0xFF and await env.read(regs.STATUS) & 1 == 0:
            break
        await Timer(100, "ns")
    else:
        faults.append("streams not stopped or BUSY still set 20 us after the radio reset")
    await env.write(regs.IRQ_STATUS, regs.IRQ_RADIO_RESET)
    await env.clocks(4)
    if dut.irq_o.value != 0:
        faults.append("irq_o still high after the status bit was cleared")
    after = [s for s in env.duc.samples[4] if s[0] > reset_end]
    if after:
        faults.append(f"stream 4 strobed {len(after)} times after the radio reset ended at cycle {reset_end}, "
                      f"first {after[0]}, last {after[-1]}")

    # the frame counter starts from 0xFFFF again: new pulses, a new arm frame, one frame checked bit-exact
    await env.drain()
    arrivals = env.mac_monitor.arrivals
    before = env.model(arrivals=arrivals)
    ports_before = [before.port_counters(p)[:7] for p in range(2)]
    cut = len(arrivals)
    env.streams.clear()
    env.timing.pulses.clear()
    first = await env.start_pulses(lead_cycles=400)
    await env.wait_radio(first + 300)
    now = await env.frame_now()
    if now != 0:
        faults.append(f"FRAME_NOW {now:#x} after the first pulse that follows the radio reset")
    arm = now + 2
    cfg = StreamConfig(**{**cfg.__dict__, "arm": arm})
    plan.cfg = cfg
    await env.configure(4, cfg)
    await env.enable(4, cfg)
    env.duc.clear(4)
    messages = build_messages(plan, [arm, arm + 1], rng, P, first_seq=50)
    sender = cocotb.start_soon(env.send_at(schedule_plan(plan, messages, first, P, rng, lead=int(40 * US))))
    await env.wait_radio(end_of_frames(first, P, cfg, 1))
    model = env.model(arrivals=env.mac_monitor.arrivals[cut:])
    faults += model.warnings
    faults += compare_outputs(env, model, 4, 1)
    for port in range(2):
        values = await env.port_counters(port)
        want = [a + b for a, b in zip(ports_before[port], model.port_counters(port)[:7])]
        if values != want:
            faults.append(f"port {port} counters after the radio reset: expected {want}, read {values}")

    # packet reset in mid-traffic; the MACs finish their frame inside it so nothing straddles the release
    await env.wait_radio(first + (arm + 1) * P + P // 3)
    reset_at = env.radio_cycle()
    env.dut.rst_pkt_ni.value = 0
    sender.cancel()
    for mac in env.macs:
        mac.clear()
    await env.clocks(12)
    await env.drain(extra_cycles=4)
    await Timer(PKT_PERIOD_PS // 4, "ps")
    env.dut.rst_pkt_ni.value = 1
    # The port takes beats from the fourth clock edge after the release, so the
    # probe's first beat is presented on that edge.
    await env.clocks(READY_EDGES - 1)
    env.macs[0].send_first(iq_packet(IqMessage(0x0404, 1, 0, 0, 8, PACK_16, [(1, 1)] * 8)))
    ident = await env.read(regs.ID)
    if ident != regs.ID_VALUE:
        faults.append(f"ID read {ident:#x} in the first cycle after the packet reset")
    late_strobes = [s for s in env.duc.samples[4] if s[0] > reset_at + 4 + 2]
    if late_strobes:
        faults.append(f"{len(late_strobes)} strobes more than four cycles into the packet reset")
    await env.clocks(300)
    for addr, value in {regs.FRAME_PERIOD: regs.RESET_PERIOD, regs.STREAM_STOPPED: 0xFF,
                        regs.eaxc_entry(0, 0): 0, regs.FREE_CELLS: regs.NUM_CELLS}.items():
        seen = await env.read(addr)
        if seen != value:
            faults.append(f"{addr:#06x} reads {seen:#x} after the packet reset, expected {value:#x}")
    counts = await env.port_counters(0)
    if counts != [0, 0, 0, 1, 0, 0, 0]:
        faults.append(f"port 0 counters after the packet reset and one probe frame: {counts}, "
                      "expected one unknown eAxC")
    env.write_pcap("resets.pcap")
    report(env, faults)


def nr_waveform(samples, backoff_db=12.0, seed=1):
    """100 MHz NR downlink (273 PRB at 30 kHz, 256QAM) from py3gpp, scaled to the backoff and quantized."""
    import py3gpp
    carrier = py3gpp.nrCarrierConfig(NSizeGrid=273, SubcarrierSpacing=30)
    grid = py3gpp.nrResourceGrid(carrier)
    rng = np.random.default_rng(seed)
    bits = rng.integers(0, 2, grid.size * 8)
    grid[:] = py3gpp.nrSymbolModulate(bits, "256QAM").reshape(grid.shape)
    waveform, info = py3gpp.nrOFDMModulate(carrier, grid)
    assert info["SampleRate"] == 122_880_000
    waveform = waveform[:samples]
    scale = 32767 * 10 ** (-backoff_db / 20) / np.sqrt(np.mean(np.abs(waveform) ** 2))
    i = np.clip(np.round(waveform.real * scale), -32768, 32767).astype(int)
    q = np.clip(np.round(waveform.imag * scale), -32768, 32767).astype(int)
    return list(zip(i.tolist(), q.tolist()))


async def nr_waveform_run(dut, phase, tap_count, pcap):
    """The NR waveform on stream 7 at 5/4, against a float64 reference whose set has the same D + phase zeros
    in front."""
    env, first, faults = await bring_up(dut)
    arm = await env.frame_now() + 2
    L, M = 5, 4
    taps = design_taps(L, M, tap_count)
    await env.set_coefficients(6, taps)
    cfg = StreamConfig(rate=0, packing=PACK_16, L=L, M=M, coef_set=6, K=0, early=EARLY, late=LATE, ta=400, arm=arm,
                       phase=phase)
    plan = StreamPlan(7, cfg, 1, 0x0307, 2, 360)
    await program_stream(env, plan)
    n_in = cfg.n_in(P)
    wave = nr_waveform(2 * n_in)
    messages = []
    seq = 0
    for rel in range(2):
        for index in range(0, n_in, plan.size):
            count = min(plan.size, n_in - index)
            chunk = wave[rel * n_in + index:rel * n_in + index + count]
            messages.append(IqMessage(0x0307, seq, arm + rel, index, count, PACK_16, chunk))
            seq += 1
    rng = random.Random(5)
    cocotb.start_soon(env.send_at(schedule_plan(plan, messages, first, P, rng, lead=int(60 * US))))
    await env.wait_radio(end_of_frames(first, P, cfg, 2))
    model = env.model()
    faults += model.warnings
    faults += compare_outputs(env, model, 7, 2)
    log_model(model)

    from scipy.signal import upfirdn
    got = np.array([complex(i, q) for _, i, q in env.duc.samples[7][:2 * cfg.n_out(P)]])
    x = np.array([complex(i, q) for i, q in wave])
    padded = np.concatenate([np.zeros(prefix_delay(L, M) + phase), np.asarray(taps, dtype=np.float64) / 2 ** 17])
    reference = upfirdn(padded, x, L, M)[:len(got)] * cfg.gain / 2 ** 17
    if len(got) < 2 * cfg.n_out(P):
        faults.append(f"only {len(got)} output samples")
    else:
        reference = np.clip(reference.real, -32768, 32767) + 1j * np.clip(reference.imag, -32768, 32767)
        error = got - reference
        signal_power = np.mean(np.abs(reference) ** 2)
        error_power = np.mean(np.abs(error) ** 2)
        ratio_db = 10 * np.log10(signal_power / error_power)
        worst = max(np.max(np.abs(error.real)), np.max(np.abs(error.imag)))
        cocotb.log.info(f"phase {phase}: error power {ratio_db:.1f} dB below the signal, worst {worst:.3f} LSB")
        if ratio_db < 80:
            faults.append(f"error power only {ratio_db:.1f} dB below the signal")
        if worst > 1.0:
            faults.append(f"output {worst:.3f} LSB from the float64 reference")
    env.write_pcap(pcap)
    report(env, faults)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_nr_waveform(dut):
    """100 MHz NR downlink at 12 dB backoff: error power and 1 LSB against a float64 reference."""
    await nr_waveform_run(dut, phase=0, tap_count=48, pcap="nr_waveform.pcap")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_nr_waveform_phase(dut):
    """The NR waveform at phase 1, on 47 taps so that the shifted set fits the engine."""
    await nr_waveform_run(dut, phase=1, tap_count=47, pcap="nr_waveform_phase.pcap")
