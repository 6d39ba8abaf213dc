import random
import sys
from dataclasses import dataclass, replace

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
from ecpri import PACK_16, PACK_BFP12  # noqa: E402
from playout import PendingConfig, StreamConfig  # noqa: E402
from resampler import D_ALIGN, design_taps  # noqa: E402
from stimulus import (StreamPlan, build_messages, check_strobes, counter_faults,  # noqa: E402
                      read_stream_counters)
from switch import arm_refusals, budget_ok, largest_rate  # noqa: E402
from test_recovery import frame_now_faults, played_faults  # noqa: E402
from test_scenarios import schedule, span_model, wait_stopped  # noqa: E402
from test_top import bring_up, log_model, report  # noqa: E402
from timebase import frame_distance  # noqa: E402

TIMEOUT_US = 2000
STATUS_STOPPED = 1 << 0
STATUS_BUSY = 1 << 0
# Registers that a take changes do so within this many radio cycles of it.
TAKE_REGISTERS = 64
# The arm check sees radio time up to 8 cycles late, and an arm write lasts up to about 12 radio cycles.
VIEW_LAG = 8
WRITE_CYCLES = 12
# Checks are kept this far after a pulse, so the packet side has seen it.
AFTER_PULSE = 100

# Streams with traffic
P_TRAFFIC = 1440
TRAFFIC_EARLY = 5000
TRAFFIC_LATE = 2400
TRAFFIC_LEAD = 3700
TRAFFIC_JITTER = 500
# Messages of a stream that stops are kept this far before the stop, where their class is certain.
STOP_MARGIN = 600
# The model flags an arm that would have been refused 64 cycles before it completed, so an arm waits this
# long after the enable.
ENABLE_TO_ARM = 80


@dataclass
class StreamView:
    """What the registers of one stream should read."""
    cfg: StreamConfig
    pending: PendingConfig
    switch: int = 0
    status: int = STATUS_STOPPED
    running: bool = False

    @property
    def armed(self):
        return bool(self.switch & regs.SWITCH_ARM)

    def words(self):
        return {"CFG": self.cfg.cfg_word(), "GAIN": self.cfg.gain, "PENDING_CFG": regs.pending_word(self.pending),
                "PENDING_GAIN": self.pending.gain, "SWITCH": self.switch, "STREAM_STATUS": self.status}


@dataclass
class FrameContext:
    frame: int
    epoch: int


def idle_views():
    return {s: StreamView(StreamConfig(), PendingConfig()) for s in range(8)}


def tap_counts(env):
    return [len(env.coefs.get(coef_set, [])) for coef_set in range(8)]


def frame_pulse(first, period, frame):
    return first + frame * period


async def view_faults(env, stream, view, what):
    faults = []
    for name, value in view.words().items():
        seen = await env.read(regs.stream_reg(stream, getattr(regs, name)))
        if seen != value:
            faults.append(f"stream {stream} {name} reads {seen:#x} {what}, expected {value:#x}")
    return faults


async def settle(env, room=300):
    """Moves clear of the pulses and returns FRAME_NOW with the epoch of its pulse."""
    now = env.radio_cycle()
    latest = max(p for p in env.timing.pulses if p <= now)
    upcoming = env.timing.next_pulse(now)
    if upcoming - now < room:
        await env.wait_radio(upcoming + AFTER_PULSE)
    elif now - latest < AFTER_PULSE:
        await env.wait_radio(latest + AFTER_PULSE)
    now = env.radio_cycle()
    epoch = max(p for p in env.timing.pulses if p <= now)
    return FrameContext(await env.frame_now(), epoch)


async def at_offset(env, offset):
    """Waits until `offset` cycles after a pulse, in this frame if that is still ahead, less the FRAME_NOW read."""
    now = env.radio_cycle()
    latest = max(p for p in env.timing.pulses if p <= now)
    target = latest + offset if latest + offset > now + 8 else env.timing.next_pulse(now) + offset
    await env.wait_radio(target - 6)
    epoch = max(p for p in env.timing.pulses if p <= target)
    return FrameContext(await env.frame_now(), epoch)


def expected_refusals(env, views, stream, frame, context):
    """Reasons for which the arm about to be written is refused. The answer must hold over the whole span of
    radio time that the check may see."""
    view = views[stream]
    others = [(v.cfg, v.pending if v.armed else None) for s, v in views.items() if s != stream and v.running]
    start = env.radio_cycle()
    verdicts = []
    for time_view in (start - VIEW_LAG, start + WRITE_CYCLES):
        verdicts.append(arm_refusals(
            cfg=view.cfg, pending=view.pending, tap_counts=tap_counts(env), period=env.period,
            frame_now=context.frame, switch_frame=frame,
            arm_frame_started=frame_distance(context.frame, view.cfg.arm) >= 0, epoch=context.epoch,
            time_view=time_view, running_others=others, armed=view.armed, running=view.running))
    if bool(verdicts[0]) != bool(verdicts[1]):
        raise AssertionError(f"arm of stream {stream} at cycle {start} is too near a boundary: {verdicts}")
    return verdicts[0]


async def try_arm(env, views, stream, frame, context, refused, what):
    """Arms a switch with the outcome the model gives. `refused` is what the case is meant to show, and a model
    that disagrees means the case does not test what it names."""
    reasons = expected_refusals(env, views, stream, frame, context)
    if bool(reasons) != refused:
        raise AssertionError(f"stream {stream} {what}: the model gives {reasons or 'accepted'}")
    cocotb.log.info(f"stream {stream} {what}: S {frame:#x}, FRAME_NOW {context.frame:#x}, "
                    f"{'refused for ' + '; '.join(reasons) if reasons else 'accepted'}")
    await env.arm_switch(stream, frame, refused=refused)
    if not refused:
        views[stream].switch = regs.SWITCH_ARM | frame
    return await view_faults(env, stream, views[stream], f"after the {what}")


async def set_pending(env, views, stream, pending):
    await env.set_pending(stream, pending)
    views[stream].pending = pending


async def enable_stream(env, views, stream, cfg):
    await env.configure(stream, cfg)
    await env.enable(stream, cfg)
    views[stream].cfg = cfg
    views[stream].running = True
    views[stream].status = 0


async def wait_taken(env, views, stream, first, frame, faults, limit=3000):
    """Polls SWITCH until ARM falls, which must not be seen before the first strobe of frame S. The view follows
    the take, and SWITCH_DONE is cleared again."""
    view = views[stream]
    strobe = frame_pulse(first, env.period, frame) + view.cfg.ta + D_ALIGN
    await env.wait_radio(strobe - 40)
    while True:
        start = env.radio_cycle()
        word = await env.read(regs.stream_reg(stream, regs.SWITCH))
        end = env.radio_cycle()
        if not word & regs.SWITCH_ARM:
            break
        if start > strobe + limit:
            faults.append(f"stream {stream}: SWITCH still {word:#x} {limit} cycles after the first strobe of "
                          f"frame {frame:#x}")
            return
        await env.clocks(8, radio=True)
    if end < strobe:
        faults.append(f"stream {stream}: SWITCH.ARM read 0 by cycle {end}, before the first strobe of frame "
                      f"{frame:#x} at {strobe}")
    cocotb.log.info(f"stream {stream}: switch for frame {frame:#x} seen taken at cycle {end}, first strobe {strobe}")
    view.cfg = view.pending.applied_to(view.cfg)
    view.switch = frame
    view.status |= regs.STATUS_SWITCH_DONE
    faults += await view_faults(env, stream, view, "after the take")
    await env.write(regs.stream_reg(stream, regs.STREAM_STATUS), regs.STATUS_SWITCH_DONE)
    view.status &= ~regs.STATUS_SWITCH_DONE


async def tap_faults(env, coef_set, taps, count):
    faults = []
    seen = await env.read(regs.tap_count(coef_set))
    if seen != count:
        faults.append(f"tap count of set {coef_set} reads {seen}, expected {count}")
    seen = await env.read(regs.tap(coef_set, 0))
    if seen != taps[0] & 0x3FFFF:
        faults.append(f"tap 0 of set {coef_set} reads {seen:#x}, expected {taps[0] & 0x3FFFF:#x}")
    return faults


async def coefficient_faults(env, coef_set, refused, what):
    """Writes tap 0 and the tap count of a set, expecting both refused or both taken, and reads them back."""
    taps = env.coefs[coef_set]
    changed = taps[0] + 1 if taps[0] < (1 << 17) - 1 else taps[0] - 1
    await env.write(regs.tap(coef_set, 0), changed & 0x3FFFF, refused=refused)
    await env.write(regs.tap_count(coef_set), len(taps) - 1, refused=refused)
    if refused:
        faults = await tap_faults(env, coef_set, taps, len(taps))
    else:
        faults = await tap_faults(env, coef_set, [changed], len(taps) - 1)
        # put the set back, so a later switch to it uses known taps
        await env.set_coefficients(coef_set, taps)
    return [f"{fault} {what}" for fault in faults]


def switch_model(env, stream, cfg, enable, arrivals, until, stop=None):
    """Model of the first span of a stream, with its switch arms and its stop."""
    model = BbyModel(env.period)
    for (port, entry), (eaxc_id, owner, valid) in env.eaxc.items():
        model.set_eaxc(port, entry, eaxc_id, owner, valid)
    for coef_set, taps in env.coefs.items():
        model.set_coefficients(coef_set, taps)
    model.enable(stream, cfg, enable)
    for frame, pending, time in env.switches.get(stream, []):
        model.arm_switch(stream, frame, pending, time)
    if stop is not None:
        model.stop(stream, stop)
    for cycle in env.timing.pulses:
        model.pulse(cycle)
    for arrival in arrivals:
        model.add_frame(arrival.port, arrival.data, arrival.bad_fcs, arrival.time)
    return model.run(until=until)


def prefix_faults(env, model, stream, frames, before):
    got = [s for s in env.duc.samples[stream] if s[0] < before]
    want = [(s.cycle, s.i, s.q) for s in model.outputs(stream, frames) if s.cycle is not None and s.cycle < before]
    if got == want:
        cocotb.log.info(f"stream {stream}: {len(got)} strobes before cycle {before} match the model")
        return []
    differ = next((k for k, (a, b) in enumerate(zip(got, want)) if a != b), min(len(got), len(want)))
    return [f"stream {stream}: {len(got)} strobes before cycle {before}, expected {len(want)}; first difference "
            f"at {differ}: seen {got[differ:differ + 1]}, expected {want[differ:differ + 1]}"]


def start_traffic(env, sends):
    if min(item[0] for item in sends) < env.radio_cycle() + 100:
        raise AssertionError("a message would be sent late, at once instead of at its lead")
    cocotb.start_soon(env.send_at(sends))


def traffic(plan_of, frames, epochs, period, rng, first_seq=0):
    """Messages of every frame, each built with the plan whose configuration that frame uses."""
    sends = []
    seq = first_seq
    for frame in frames:
        plan = plan_of(frame)
        messages = build_messages(plan, [frame], rng, period, first_seq=seq)
        seq += len(messages)
        sends += schedule(plan, messages, epochs, rng, lead=TRAFFIC_LEAD, jitter=TRAFFIC_JITTER)
    return sends


# Refusals

P_REFUSALS = 2304


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_switch_refusals(dut):
    """Each arm check refuses alone, a refused write changes nothing, and the arms at the limits are taken."""
    period = P_REFUSALS
    env, first, faults = await bring_up(dut, period)
    await env.set_coefficients(0, design_taps(3, 2, 24))
    await env.set_coefficients(2, design_taps(4, 3, 16))
    valid = PendingConfig(rate=0, L=3, M=2, coef_set=0, gain=0x1F000)
    views = idle_views()

    # Stream 1's early limit puts the opening of the window of S = FRAME_NOW + 2 inside the current frame.
    # Stream 4's early limit is below P + TA, so S = FRAME_NOW + 1 can be named before its window opens, and
    # its late limit, 100 cycles above LATE_MIN, is short of K = 3 at 1/8 from 30.72 Msps.
    arm = (await env.frame_now() + 4) & 0xFFFF
    wide = StreamConfig(rate=0, packing=PACK_16, L=3, M=2, coef_set=0, K=0, early=4000, late=2148, ta=200, arm=arm)
    narrow = StreamConfig(rate=0, packing=PACK_16, L=1, M=1, coef_set=2, K=3, early=2200, late=2148, ta=200,
                          arm=arm)
    await enable_stream(env, views, 1, wide)
    await enable_stream(env, views, 4, narrow)

    # stream 2 is configured like stream 1 but stopped: it takes pending values and no arm
    await env.configure(2, wide)
    views[2].cfg = wide
    await set_pending(env, views, 2, valid)
    context = await settle(env)
    faults += await try_arm(env, views, 2, (arm + 2) & 0xFFFF, context, True, "arm of a stopped stream")

    # before the arm frame starts, S must lie after it
    await set_pending(env, views, 1, PendingConfig(rate=0, L=4, M=3, coef_set=2, gain=0x10000))
    context = await settle(env)
    if frame_distance(context.frame, arm) >= 0:
        raise AssertionError("the arm frame started during the setup")
    faults += await try_arm(env, views, 1, arm, context, True, "arm for the arm frame before it starts")
    faults += await try_arm(env, views, 1, (arm + 1) & 0xFFFF, context, False,
                            "arm for the frame after the arm frame")

    # armed: another arm and a write with ARM clear are refused
    context = await settle(env)
    faults += await try_arm(env, views, 1, (context.frame + 9) & 0xFFFF, context, True, "second arm")
    await env.write(regs.stream_reg(1, regs.SWITCH), (context.frame + 9) & 0xFFFF, refused=True)
    faults += await view_faults(env, 1, views[1], "after a SWITCH write with ARM clear while armed")
    await wait_taken(env, views, 1, first, (arm + 1) & 0xFFFF, faults)

    # pending values that the checks refuse, each alone
    bad = [
        ("L of 0", PendingConfig(rate=0, L=0, M=1, coef_set=2)),
        ("M of 9", PendingConfig(rate=0, L=1, M=9, coef_set=2)),
        ("L of 9", PendingConfig(rate=2, L=9, M=1, coef_set=2)),
        ("L and M not coprime", PendingConfig(rate=0, L=2, M=4, coef_set=2)),
        ("rate code 3", PendingConfig(rate=3, L=1, M=1, coef_set=2)),
        ("a set of no taps", PendingConfig(rate=0, L=1, M=1, coef_set=1)),
        ("L above M x cps", PendingConfig(rate=0, L=5, M=1, coef_set=2)),
        ("P not a multiple of cps x M", PendingConfig(rate=2, L=1, M=5, coef_set=2)),
    ]
    for what, pending in bad:
        await set_pending(env, views, 1, pending)
        context = await settle(env)
        faults += await try_arm(env, views, 1, (context.frame + 3) & 0xFFFF, context, True, f"arm with {what}")
    await set_pending(env, views, 4, PendingConfig(rate=2, L=1, M=8, coef_set=2))
    context = await settle(env)
    faults += await try_arm(env, views, 4, (context.frame + 3) & 0xFFFF, context, True,
                            "arm whose ratio leaves the late limit short of K")

    # SWITCH with ARM clear is refused with nothing armed too
    await set_pending(env, views, 1, valid)
    context = await settle(env)
    await env.write(regs.stream_reg(1, regs.SWITCH), (context.frame + 3) & 0xFFFF, refused=True)
    faults += await view_faults(env, 1, views[1], "after a SWITCH write with ARM clear")

    # frame distance: 1 and 32,768 ahead are refused, 32,767 ahead is taken
    await set_pending(env, views, 4, PendingConfig(rate=0, L=1, M=1, coef_set=2, gain=0x8000))
    context = await at_offset(env, AFTER_PULSE)
    faults += await try_arm(env, views, 4, (context.frame + 1) & 0xFFFF, context, True, "arm one frame ahead")
    context = await settle(env)
    faults += await try_arm(env, views, 4, (context.frame + 0x8000) & 0xFFFF, context, True,
                            "arm 32,768 frames ahead")
    faults += await try_arm(env, views, 4, (context.frame + 0x7FFF) & 0xFFFF, context, False,
                            "arm 32,767 frames ahead")
    faults += await try_arm(env, views, 4, (context.frame + 2) & 0xFFFF, context, True, "arm while armed")

    # Stream 1's window of S = FRAME_NOW + 2 opens at epoch + 2P + TA - early. An arm 80 cycles after that
    # is refused, and one 100 cycles before it in the next frame is taken.
    opens = 2 * period + wide.ta - wide.early
    context = await at_offset(env, opens + 80)
    faults += await try_arm(env, views, 1, (context.frame + 2) & 0xFFFF, context, True, "arm after the window opened")
    context = await at_offset(env, opens - 100)
    faults += await try_arm(env, views, 1, (context.frame + 2) & 0xFFFF, context, False,
                            "arm just before the window opens")
    await wait_taken(env, views, 1, first, (context.frame + 2) & 0xFFFF, faults)

    # a packet reset with stream 4 still armed clears every switch register
    await env.reset_pkt()
    await env.clocks(20)
    for stream in (1, 2, 4):
        faults += await view_faults(env, stream, StreamView(StreamConfig(), PendingConfig()), "after a packet reset")
    report(env, faults)


# Engine budget

P_BUDGET = 1024


def budget_config(rate, L, M, coef_set, arm):
    return StreamConfig(rate=rate, packing=PACK_16, L=L, M=M, coef_set=coef_set, K=0, early=2400, late=2148, ta=100,
                        arm=arm)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_switch_budget(dut):
    """An armed stream counts at its largest block rate in every arm and enable check."""
    period = P_BUDGET
    env, first, faults = await bring_up(dut, period)
    await env.set_coefficients(0, design_taps(3, 2, 24))
    await env.set_coefficients(1, design_taps(2, 1, 24))
    await env.set_coefficients(2, design_taps(3, 2, 30))
    views = idle_views()

    def running():
        return [(view.cfg, view.pending if view.armed else None) for view in views.values() if view.running]

    async def try_enable(stream, fits, what):
        context = await settle(env)
        cfg = budget_config(0, 3, 2, 0, (context.frame + 3) & 0xFFFF)
        if budget_ok(running() + [(cfg, None)]) != fits:
            raise AssertionError(f"enable of stream {stream} {what}: the model gives the other outcome")
        cocotb.log.info(f"enable of stream {stream} {what}: {'fits' if fits else 'over the budget'}")
        await env.configure(stream, cfg)
        await env.enable(stream, cfg, refused=not fits)
        if fits:
            views[stream].cfg = cfg
            views[stream].running = True
            views[stream].status = 0
        enable = await env.read(regs.stream_reg(stream, regs.ENABLE))
        stopped = await env.read(regs.STREAM_STOPPED) >> stream & 1
        if (enable, stopped) != ((1, 0) if fits else (0, 1)):
            faults.append(f"stream {stream} reads ENABLE {enable} and STOPPED {stopped} after the enable {what}")

    # six streams at 3/2 from 122.88 Msps and stream 0 at 2/1 from 30.72 Msps, 3/4 + 1/16 in all
    arm = (await env.frame_now() + 3) & 0xFFFF
    for stream in range(1, 7):
        await enable_stream(env, views, stream, budget_config(0, 3, 2, 0, arm))
    await enable_stream(env, views, 0, budget_config(2, 2, 1, 1, arm))
    await env.wait_radio(frame_pulse(first, period, arm) + AFTER_PULSE)

    # 3/2 to 1/2 at 122.88 Msps: the old and new rates are 1/8, the junction's is 3/8
    await set_pending(env, views, 1, PendingConfig(rate=0, L=1, M=2, coef_set=0))
    if largest_rate(views[1].cfg, views[1].pending) * 8 != 3:
        raise AssertionError("the junction rate of stream 1's switch is not 3/8")
    context = await settle(env)
    faults += await try_arm(env, views, 1, (context.frame + 4) & 0xFFFF, context, True,
                            "arm whose junction exceeds the budget")

    # stream 0 to 2/1 at 122.88 Msps counts at 1/4 and fills the engine exactly
    await set_pending(env, views, 0, PendingConfig(rate=0, L=2, M=1, coef_set=1))
    context = await settle(env)
    fast = (context.frame + 4) & 0xFFFF
    faults += await try_arm(env, views, 0, fast, context, False, "arm that fills the engine")
    await try_enable(7, False, "beside the armed switch")

    # stream 1 to 2/1 at 122.88 Msps would fit with stream 0 at its old rate, but not at its largest
    await set_pending(env, views, 1, PendingConfig(rate=0, L=2, M=1, coef_set=1))
    if not budget_ok([(v.cfg, v.pending if s == 1 else None) for s, v in views.items() if v.running]):
        raise AssertionError("stream 1's switch does not fit even with stream 0 at its old rate")
    context = await settle(env)
    faults += await try_arm(env, views, 1, (context.frame + 4) & 0xFFFF, context, True,
                            "arm over the budget beside the armed switch")

    # a coefficient-only switch keeps its rate and is taken on a full engine
    await set_pending(env, views, 1, PendingConfig(rate=0, L=3, M=2, coef_set=2, gain=0x1C000))
    context = await settle(env)
    coefficient_only = (context.frame + 4) & 0xFFFF
    faults += await try_arm(env, views, 1, coefficient_only, context, False, "coefficient-only arm on a full engine")

    await wait_taken(env, views, 0, first, fast, faults)
    await wait_taken(env, views, 1, first, coefficient_only, faults)
    await try_enable(7, False, "after the switch to 2/1 at 122.88 Msps")

    # back to 2/1 at 30.72 Msps counts at 1/4 until the take and at 1/16 after it
    await set_pending(env, views, 0, PendingConfig(rate=2, L=2, M=1, coef_set=1))
    context = await settle(env)
    slow = (context.frame + 4) & 0xFFFF
    faults += await try_arm(env, views, 0, slow, context, False, "arm back to 30.72 Msps")
    await try_enable(7, False, "beside the switch back")
    await wait_taken(env, views, 0, first, slow, faults)
    await try_enable(7, True, "after the switch back")
    report(env, faults)


# Write protection

P_PROTECT = 1024


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_switch_write_protect(dut):
    """While armed, the pending registers, SWITCH and the named set are locked, and a take frees them."""
    period = P_PROTECT
    env, first, faults = await bring_up(dut, period)
    for coef_set, (L, M, count) in {0: (3, 2, 24), 3: (3, 4, 36), 5: (2, 1, 20), 6: (1, 1, 8)}.items():
        await env.set_coefficients(coef_set, design_taps(L, M, count))
    views = idle_views()
    stream = 2

    # reserved bits of the pending registers read 0
    await env.write(regs.stream_reg(stream, regs.PENDING_CFG), 0xFFFFFFFF)
    await env.write(regs.stream_reg(stream, regs.PENDING_GAIN), 0xFFFFFFFF)
    views[stream].pending = PendingConfig(rate=3, L=15, M=15, coef_set=7, gain=0x3FFFF, phase=7)
    faults += await view_faults(env, stream, views[stream], "after all ones were written to the pending registers")

    arm = (await env.frame_now() + 2) & 0xFFFF
    await enable_stream(env, views, stream, budget_config(0, 3, 2, 0, arm))
    # stream 6 is stopped and names set 5, which locks nothing
    await set_pending(env, views, 6, PendingConfig(rate=0, L=2, M=1, coef_set=5))
    await set_pending(env, views, stream, PendingConfig(rate=1, L=3, M=4, coef_set=3, gain=0x1C000))
    context = await settle(env)
    frame = (context.frame + 4) & 0xFFFF
    faults += await try_arm(env, views, stream, frame, context, False, "arm to set 3")

    # armed: the pending registers and SWITCH are locked
    other = PendingConfig(rate=0, L=1, M=1, coef_set=6, gain=0x12345)
    await env.write(regs.stream_reg(stream, regs.PENDING_CFG), regs.pending_word(other), refused=True)
    await env.write(regs.stream_reg(stream, regs.PENDING_GAIN), other.gain, refused=True)
    await env.write(regs.stream_reg(stream, regs.SWITCH), regs.SWITCH_ARM | (frame + 1) & 0xFFFF, refused=True)
    await env.write(regs.stream_reg(stream, regs.SWITCH), (frame + 1) & 0xFFFF, refused=True)
    faults += await view_faults(env, stream, views[stream], "after writes while armed")

    # the named set is locked like the set in use, the others are not
    faults += await coefficient_faults(env, 3, True, "while an armed switch names set 3")
    faults += await coefficient_faults(env, 0, True, "while set 0 is in use")
    faults += await coefficient_faults(env, 5, False, "while a stopped stream names set 5")
    faults += await coefficient_faults(env, 6, False, "while set 6 is free")
    await set_pending(env, views, 6, PendingConfig(rate=1, L=1, M=1, coef_set=6, gain=0x4000))
    faults += await view_faults(env, 6, views[6], "after a pending write beside an armed stream")

    # after the take: the pending registers are free, set 3 is in use and set 0 is free
    await wait_taken(env, views, stream, first, frame, faults)
    await set_pending(env, views, stream, other)
    await set_pending(env, views, stream, PendingConfig(rate=0, L=3, M=2, coef_set=0, gain=0x20000))
    faults += await view_faults(env, stream, views[stream], "after pending writes following the take")
    faults += await coefficient_faults(env, 3, True, "while set 3 is in use after the take")
    faults += await coefficient_faults(env, 0, False, "after the take left set 0")

    # a second switch back to set 0 locks it again, and its take frees set 3
    context = await settle(env)
    frame = (context.frame + 4) & 0xFFFF
    faults += await try_arm(env, views, stream, frame, context, False, "arm after the first take")
    faults += await coefficient_faults(env, 0, True, "while the second switch names set 0")
    await wait_taken(env, views, stream, first, frame, faults)
    faults += await coefficient_faults(env, 3, False, "after the second take left set 3")
    faults += await coefficient_faults(env, 0, True, "while set 0 is in use again")
    report(env, faults)


# Status, interrupt and output across the take

@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_switch_done_status(dut):
    """SWITCH_DONE, its interrupt and the new CFG and GAIN come with the take, and the output follows the model
    across it."""
    period = P_TRAFFIC
    env, first, faults = await bring_up(dut, period)
    rng = random.Random(81)
    stream = 5
    await env.set_coefficients(2, design_taps(3, 2, 36))
    await env.set_coefficients(4, design_taps(4, 5, 40))
    await env.write(regs.IRQ_ENABLE, regs.IRQ_SWITCH_DONE)

    # 3/2 at 61.44 Msps to 4/5 at 122.88 Msps on another set and gain, with BFP12 and K = 2 kept
    context = await at_offset(env, AFTER_PULSE)
    arm = (context.frame + 4) & 0xFFFF
    old = StreamConfig(rate=1, packing=PACK_BFP12, L=3, M=2, coef_set=2, K=2, early=TRAFFIC_EARLY,
                       late=TRAFFIC_LATE, ta=300, arm=arm)
    pending = PendingConfig(rate=0, L=4, M=5, coef_set=4, gain=0x18000)
    new = pending.applied_to(old)
    views = idle_views()
    plan_old = StreamPlan(stream, old, 1, 0x0B05, 3, 60)
    plan_new = StreamPlan(stream, new, 1, 0x0B05, 3, 60)
    await env.set_eaxc(plan_old.port, plan_old.entry, plan_old.eaxc_id, stream)
    await enable_stream(env, views, stream, old)
    await set_pending(env, views, stream, pending)
    await env.clocks(ENABLE_TO_ARM, radio=True)
    frame = (arm + 2) & 0xFFFF
    faults += await try_arm(env, views, stream, frame, context, False, "arm two frames after the arm frame")

    # frames before S are judged at the old rate whenever they come, so only the enable must precede them
    epochs = {f: frame_pulse(first, period, f) for f in range(arm, arm + 5)}
    sends = traffic(lambda f: plan_new if frame_distance(f, frame) >= 0 else plan_old, range(arm, arm + 4), epochs,
                    period, rng)
    start_traffic(env, sends)

    # before the take: armed, no status and no interrupt
    strobe = epochs[frame] + old.ta + D_ALIGN
    await env.wait_radio(strobe - 300)
    faults += await view_faults(env, stream, views[stream], "before the take")
    if await env.read(regs.IRQ_STATUS) & regs.IRQ_SWITCH_DONE or int(dut.irq_o.value):
        faults.append("interrupt raised before the take")

    # registers read around the take, each with the cycles its read spanned
    reads = []
    await env.wait_radio(strobe - 120)
    while env.radio_cycle() < strobe + 320:
        for name in ("SWITCH", "STREAM_STATUS", "CFG", "GAIN"):
            start = env.radio_cycle()
            value = await env.read(regs.stream_reg(stream, getattr(regs, name)))
            reads.append((name, start, env.radio_cycle(), value))
        start = env.radio_cycle()
        value = await env.read(regs.IRQ_STATUS) & regs.IRQ_SWITCH_DONE
        reads.append(("IRQ_STATUS", start, env.radio_cycle(), value))
        reads.append(("irq_o", env.radio_cycle(), env.radio_cycle(), int(dut.irq_o.value)))

    after = StreamView(new, pending, frame, regs.STATUS_SWITCH_DONE, True)
    faults += await view_faults(env, stream, after, "after the take")

    # status and interrupt clear apart, and irq_o follows IRQ_ENABLE
    if not await env.read(regs.IRQ_STATUS) & regs.IRQ_SWITCH_DONE:
        faults.append("IRQ_STATUS.SWITCH_DONE clear after the take")
    await env.write(regs.stream_reg(stream, regs.STREAM_STATUS), regs.STATUS_SWITCH_DONE)
    after.status = 0
    faults += await view_faults(env, stream, after, "after STATUS.SWITCH_DONE was cleared")
    if not await env.read(regs.IRQ_STATUS) & regs.IRQ_SWITCH_DONE:
        faults.append("clearing STATUS.SWITCH_DONE cleared IRQ_STATUS.SWITCH_DONE too")
    await env.write(regs.IRQ_ENABLE, 0)
    await env.clocks(4)
    if int(dut.irq_o.value):
        faults.append("irq_o high with SWITCH_DONE set but not enabled")
    await env.write(regs.IRQ_ENABLE, regs.IRQ_SWITCH_DONE)
    await env.clocks(4)
    if not int(dut.irq_o.value):
        faults.append("irq_o low with SWITCH_DONE set and enabled")
    await env.write(regs.IRQ_STATUS, regs.IRQ_SWITCH_DONE)
    await env.clocks(4)
    if await env.read(regs.IRQ_STATUS) & regs.IRQ_SWITCH_DONE or int(dut.irq_o.value):
        faults.append("interrupt still raised after IRQ_STATUS.SWITCH_DONE was cleared")

    # the reads around the take against the model's take, allowing 64 cycles for the registers and a few
    # packet cycles more for irq_o
    await env.wait_radio(epochs[arm + 4] + new.ta + D_ALIGN + 200)
    model = env.model()
    faults += model.warnings
    log_model(model)
    taken = model.switch_taken(stream)
    if len(taken) != 1:
        raise AssertionError(f"the model takes {len(taken)} switches, expected one")
    take = taken[0]
    cocotb.log.info(f"model takes the switch at cycle {take}, first strobe of frame {frame:#x} at {strobe}")
    before = {"SWITCH": regs.SWITCH_ARM | frame, "STREAM_STATUS": 0, "CFG": old.cfg_word(), "GAIN": old.gain,
              "IRQ_STATUS": 0, "irq_o": 0}
    later = {"SWITCH": frame, "STREAM_STATUS": regs.STATUS_SWITCH_DONE, "CFG": new.cfg_word(), "GAIN": new.gain,
             "IRQ_STATUS": regs.IRQ_SWITCH_DONE, "irq_o": 1}
    sides = {"before": 0, "after": 0}
    for name, start, end, value in reads:
        settled = take + TAKE_REGISTERS + (8 if name == "irq_o" else 0)
        if end < take:
            want, side = before[name], "before"
        elif start > settled:
            want, side = later[name], "after"
        else:
            continue
        sides[side] += 1
        if value != want:
            faults.append(f"{name} read from cycle {start} to {end} is {value:#x}, expected {want:#x} ({side} the "
                          f"take at {take})")
    cocotb.log.info(f"reads around the take: {sides['before']} before it and {sides['after']} after it")
    if not all(sides.values()):
        raise AssertionError(f"the reads around the take at {take} do not fall on both sides of it: {sides}")

    faults += check_strobes(env, model, stream, 4)[0]
    values, start, end = await read_stream_counters(env, stream)
    faults += counter_faults(model, stream, values, start, end, skip=(7,))
    report(env, faults)


# Stop and radio reset with a switch armed

async def armed_stream(env, first, rng, stream, entry, eaxc_id, frames_to_switch, cut_off):
    """Enables a stream with traffic for its first two frames, sent only up to `cut_off` cycles after the arm
    frame's pulse, and arms a switch `frames_to_switch` frames after the arm frame. Returns the views, the plan
    and the frame epochs."""
    period = env.period
    await env.set_coefficients(1, design_taps(3, 2, 32))
    await env.set_coefficients(3, design_taps(2, 1, 24))
    context = await at_offset(env, AFTER_PULSE)
    arm = (context.frame + 4) & 0xFFFF
    cfg = StreamConfig(rate=0, packing=PACK_16, L=3, M=2, coef_set=1, K=1, early=TRAFFIC_EARLY, late=TRAFFIC_LATE,
                       ta=200, arm=arm)
    plan = StreamPlan(stream, cfg, 0, eaxc_id, entry, 120)
    views = idle_views()
    await env.set_eaxc(plan.port, plan.entry, plan.eaxc_id, stream)
    await enable_stream(env, views, stream, cfg)
    await set_pending(env, views, stream, PendingConfig(rate=2, L=2, M=1, coef_set=3, gain=0x24000))
    await env.clocks(ENABLE_TO_ARM, radio=True)
    frame = (arm + frames_to_switch) & 0xFFFF
    faults = await try_arm(env, views, stream, frame, context, False,
                           f"arm {frames_to_switch} frames after the arm frame")
    epochs = {f: frame_pulse(first, period, f) for f in range(arm, arm + 3)}
    sends = traffic(lambda f: plan, range(arm, arm + 2), epochs, period, rng)
    start_traffic(env, [item for item in sends if item[0] < epochs[arm] + cut_off - STOP_MARGIN])
    return views, plan, epochs, faults


def cancelled(view):
    view.switch &= ~regs.SWITCH_ARM
    view.status = STATUS_STOPPED | regs.STATUS_SWITCH_CANCELLED
    view.running = False


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_switch_stop_armed(dut):
    """Clearing ENABLE cancels an armed switch, and the stream enabled again plays its old configuration."""
    period = P_TRAFFIC
    env, first, faults = await bring_up(dut, period)
    rng = random.Random(82)
    stream = 3
    await env.write(regs.IRQ_ENABLE, regs.IRQ_SWITCH_DONE)

    # stop in the middle of the frame after the arm frame, well before frame S - 1
    cut_off = period + period // 2
    views, plan, epochs, found = await armed_stream(env, first, rng, stream, 2, 0x0C03, 6, cut_off)
    faults += found
    view = views[stream]
    cfg = plan.cfg
    frame = view.switch & 0xFFFF
    await env.wait_radio(epochs[cfg.arm] + cut_off)
    await env.stop(stream)
    stop_at = env.stops[stream]
    switch = await env.read(regs.stream_reg(stream, regs.SWITCH))
    status = await env.read(regs.stream_reg(stream, regs.STREAM_STATUS))
    if switch != frame or not status & regs.STATUS_SWITCH_CANCELLED:
        faults.append(f"SWITCH {switch:#x} and STATUS {status:#x} right after the stop, expected {frame:#x} and "
                      "SWITCH_CANCELLED")
    # a stopping stream takes no arm
    stopping = not await env.read(regs.STREAM_STOPPED) >> stream & 1
    await env.arm_switch(stream, frame, refused=True)
    if not stopping:
        cocotb.log.warning(f"stream {stream} stopped before the arm while stopping could be tried")
    if not await wait_stopped(env, 1 << stream):
        faults.append(f"stream {stream} did not stop within 20 us")
    cancelled(view)
    faults += await view_faults(env, stream, view, "after the stop")

    # the set that the cancelled switch named is free again
    faults += await coefficient_faults(env, 3, False, "after the switch naming set 3 was cancelled")
    late = [s for s in env.duc.samples[stream] if s[0] > stop_at + 8]
    if late:
        faults.append(f"stream {stream} strobed {len(late)} times after the stop, first at cycle {late[0][0]}")
    await env.write(regs.stream_reg(stream, regs.STREAM_STATUS), regs.STATUS_SWITCH_CANCELLED)
    view.status = STATUS_STOPPED
    faults += await view_faults(env, stream, view, "after SWITCH_CANCELLED was cleared")

    # the first span up to the stop
    cut = len(env.mac_monitor.arrivals)
    first_span = switch_model(env, stream, cfg, env.streams[stream][1], env.mac_monitor.arrivals, env.radio_cycle(),
                              stop=stop_at)
    faults += first_span.warnings
    if first_span.switch_taken(stream):
        raise AssertionError("the model takes a switch that a stop cancelled")
    faults += prefix_faults(env, first_span, stream, 2, stop_at)

    # enabled again with the old configuration, across the frame where the switch would have been
    context = await settle(env)
    again = replace(cfg, arm=max(context.frame + 3, frame - 1) & 0xFFFF)
    if frame_distance(frame, again.arm) not in (0, 1):
        cocotb.log.warning(f"the second run starts at frame {again.arm:#x}, after frame S {frame:#x}")
    plan.cfg = again
    env.duc.clear(stream)
    base = await env.stream_counters(stream)
    await enable_stream(env, views, stream, again)
    epochs = {f: frame_pulse(first, period, f) for f in range(again.arm, again.arm + 3)}
    start_traffic(env, traffic(lambda f: plan, range(again.arm, again.arm + 2), epochs, period, rng, first_seq=40))
    await env.wait_radio(epochs[again.arm + 2] + again.ta + D_ALIGN + 200)
    second = span_model(env, {stream: (again, env.streams[stream][1], None)}, env.coefs,
                        env.mac_monitor.arrivals[cut:], env.radio_cycle())
    faults += second.warnings
    log_model(second)
    faults += await played_faults(env, second, [stream], 2, base={stream: base})
    faults += await view_faults(env, stream, view, "in the second run, past frame S")
    if await env.read(regs.IRQ_STATUS) & regs.IRQ_SWITCH_DONE or int(dut.irq_o.value):
        faults.append("SWITCH_DONE interrupt raised by a cancelled switch")
    report(env, faults)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_switch_radio_reset_armed(dut):
    """A radio reset stops the stream and cancels its armed switch, and the stream plays its old configuration
    on the new pulses."""
    period = P_TRAFFIC
    env, first, faults = await bring_up(dut, period)
    rng = random.Random(83)
    stream = 6
    await env.write(regs.IRQ_ENABLE, regs.IRQ_SWITCH_DONE | regs.IRQ_RADIO_RESET)

    # radio reset a third into the frame after the arm frame, the pulses stopping with it
    cut_off = period + period // 3
    views, plan, epochs, found = await armed_stream(env, first, rng, stream, 4, 0x0C06, 3, cut_off)
    faults += found
    view = views[stream]
    cfg = plan.cfg
    frame = view.switch & 0xFFFF
    await env.wait_radio(epochs[cfg.arm] + cut_off)
    env.timing.stop()
    dut.rst_radio_ni.value = 0
    reset_at = env.radio_cycle() + 1
    await env.clocks(150, radio=True)

    # held in reset: cancelled and BUSY, and neither an arm nor an enable is taken
    switch = await env.read(regs.stream_reg(stream, regs.SWITCH))
    status = await env.read(regs.stream_reg(stream, regs.STREAM_STATUS))
    if switch != frame or status & ~STATUS_STOPPED != regs.STATUS_SWITCH_CANCELLED:
        faults.append(f"SWITCH {switch:#x} and STATUS {status:#x} in the radio reset, expected {frame:#x} and "
                      "SWITCH_CANCELLED")
    if not await env.read(regs.STATUS) & STATUS_BUSY:
        faults.append("STATUS.BUSY clear while the radio side is in reset")
    await env.arm_switch(stream, (frame + 1) & 0xFFFF, refused=True)
    await env.write(regs.stream_reg(stream, regs.ENABLE), 1, refused=True)
    await env.clocks(100, radio=True)
    await Timer(1, "ns")
    dut.rst_radio_ni.value = 1
    reset_end = env.radio_cycle()

    for _ in range(200):
        if await env.read(regs.STATUS) == 0 and await env.read(regs.STREAM_STOPPED) == 0xFF:
            break
        await Timer(100, "ns")
    else:
        faults.append("BUSY set or the stream not stopped 20 us after the radio reset")
    cancelled(view)
    faults += await view_faults(env, stream, view, "after the radio reset")
    irq = await env.read(regs.IRQ_STATUS)
    if irq != regs.IRQ_RADIO_RESET:
        faults.append(f"IRQ_STATUS {irq:#x} after the radio reset, expected RADIO_RESET alone")
    late = [s for s in env.duc.samples[stream] if s[0] >= reset_at]
    if late:
        faults.append(f"stream {stream} strobed {len(late)} times from the radio reset on, first at {late[0][0]}")
    await env.write(regs.IRQ_STATUS, irq)
    await env.write(regs.stream_reg(stream, regs.STREAM_STATUS), regs.STATUS_SWITCH_CANCELLED)
    view.status = STATUS_STOPPED

    # the first span up to the reset
    cut = len(env.mac_monitor.arrivals)
    first_span = switch_model(env, stream, cfg, env.streams[stream][1], env.mac_monitor.arrivals, reset_at,
                              stop=reset_at)
    faults += first_span.warnings
    if first_span.switch_taken(stream):
        raise AssertionError("the model takes a switch that a radio reset cancelled")
    faults += prefix_faults(env, first_span, stream, 2, reset_at)

    # new pulses from frame 0, the old configuration enabled again
    env.streams.clear()
    restart = await env.start_pulses(lead_cycles=400)
    now, pulse, found = await frame_now_faults(env, "after the radio reset", since=restart)
    faults += found
    again = replace(cfg, arm=(now + 3) & 0xFFFF)
    plan.cfg = again
    env.duc.clear(stream)
    base = await env.stream_counters(stream)
    await enable_stream(env, views, stream, again)
    epochs = {again.arm + k: pulse + (3 + k) * period for k in range(3)}
    start_traffic(env, traffic(lambda f: plan, range(again.arm, again.arm + 2), epochs, period, rng, first_seq=60))
    await env.wait_radio(epochs[again.arm + 2] + again.ta + D_ALIGN + 200)
    second = span_model(env, {stream: (again, env.streams[stream][1], None)}, env.coefs,
                        env.mac_monitor.arrivals[cut:], env.radio_cycle(), since=restart)
    faults += second.warnings
    log_model(second)
    faults += await played_faults(env, second, [stream], 2, base={stream: base})
    faults += await view_faults(env, stream, view, "in the run after the radio reset")
    if await env.read(regs.IRQ_STATUS) & regs.IRQ_SWITCH_DONE:
        faults.append("SWITCH_DONE set in the run after the radio reset")
    cocotb.log.info(f"radio reset from cycle {reset_at} to {reset_end}")
    report(env, faults)
