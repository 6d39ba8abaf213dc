import random
import sys
from dataclasses import replace
from fractions import Fraction

# Heavy imports with cocotb's assertion rewriting off, as in test_top.
_rewriters = [hook for hook in sys.meta_path if type(hook).__name__ == "AssertionRewritingHook"]
for _hook in _rewriters:
    sys.meta_path.remove(_hook)
import numpy as np  # noqa: E402
import scapy.all  # noqa: E402, F401
import scipy.signal  # noqa: E402, F401
sys.meta_path[:0] = _rewriters

import cocotb  # noqa: E402
from scipy.signal import upfirdn  # noqa: E402

import regs  # noqa: E402
import switch  # noqa: E402
from control import enable_refusals  # noqa: E402
from ecpri import PACK_16  # noqa: E402
from playout import PendingConfig, StreamConfig  # noqa: E402
from resampler import design_taps, prefix_delay  # noqa: E402
from stimulus import StreamPlan, build_messages, frame_configs, switch_schedule  # noqa: E402
from test_switch import EARLY, JITTER, LATE, LEAD, P, start  # noqa: E402
from test_switch_regs import (AFTER_PULSE, expected_refusals, frame_pulse, idle_views, set_pending,  # noqa: E402
                              settle, tap_counts, try_arm, view_faults, wait_taken)
from test_top import bring_up, report  # noqa: E402

TIMEOUT_US = 1000


def reference_outputs(taps, x, L, M, phase, K, count, gain):
    """Output samples K to K + count - 1 from scipy's upfirdn of the set behind D + phase zeros, with the
    aligner's gain, rounding half to even and saturation."""
    padded = np.concatenate([np.zeros(prefix_delay(L, M) + phase), np.asarray(taps, dtype=np.float64)])
    y = upfirdn(padded, np.asarray(x, dtype=np.float64), L, M)
    y = np.concatenate([y, np.zeros(max(0, K + count - len(y)))])[K:K + count]
    # every sum is below 2**53, so float64 holds it exactly
    return [max(-32768, min(32767, round(Fraction(int(v) * gain, 1 << 34)))) for v in y]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_phase_side_by_side(dut):
    """Two 3/2 streams from 122.88 Msps play the same messages, one at phase 0 and one at phase 1.

    Both streams must match the model strobe by strobe, and each must match scipy's upfirdn of its own
    delayed set on the same inputs, so the two outputs differ exactly where upfirdn says they do."""
    bench = await start(dut, 301)
    env = bench.env
    taps = design_taps(3, 2, 47)
    base = StreamConfig(rate=0, packing=PACK_16, L=3, M=2, coef_set=4, K=2, early=EARLY, late=LATE, ta=300,
                        gain=0x1E000)
    plans = [StreamPlan(2, base, 0, 0x0612, 2, 168, amplitude=8000),
             StreamPlan(6, replace(base, phase=1), 1, 0x0616, 6, 168, amplitude=8000)]
    arm = await bench.program(plans, {4: taps})
    for plan in plans:
        word = await env.read(regs.stream_reg(plan.stream, regs.CFG))
        if word != plan.cfg.cfg_word():
            bench.faults.append(f"stream {plan.stream}: CFG {word:#x}, expected {plan.cfg.cfg_word():#x}")

    # one set of messages, sent on both eAxC IDs with jitter of their own
    last = arm + 3
    frames = range(arm, last + 1)
    messages = build_messages(plans[0], frames, bench.rng, P)
    sends = []
    for plan in plans:
        copies = [replace(m, pc_id=plan.eaxc_id) for m in messages]
        configs = frame_configs(plan.cfg, {}, frames)
        sends += switch_schedule(plan, copies, configs, bench.epochs, bench.rng, LEAD, JITTER)
    if min(send[0] for send in sends) <= env.radio_cycle():
        bench.faults.append("setup: a message is due before the traffic starts")
    cocotb.start_soon(env.send_at(sends))
    bench.last_frame = last
    await bench.read_zero_filled()

    x_i = [i for m in messages for i, _ in m.samples]
    x_q = [q for m in messages for _, q in m.samples]
    count = len(frames) * base.n_out(P)

    def upfirdn_faults(model):
        faults = []
        wanted = {}
        for plan in plans:
            cfg = plan.cfg
            wanted[plan.stream] = list(zip(
                reference_outputs(taps, x_i, cfg.L, cfg.M, cfg.phase, cfg.K, count, cfg.gain),
                reference_outputs(taps, x_q, cfg.L, cfg.M, cfg.phase, cfg.K, count, cfg.gain)))
            seen = [(i, q) for _, i, q in env.duc.samples[plan.stream][:count]]
            bad = [k for k, (a, b) in enumerate(zip(seen, wanted[plan.stream])) if a != b]
            if len(seen) < count:
                faults.append(f"stream {plan.stream}: {len(seen)} strobes, expected {count}")
            if bad:
                k = bad[0]
                faults.append(f"stream {plan.stream} at phase {cfg.phase}: {len(bad)} strobes differ from upfirdn, "
                              f"first output {k}: seen {seen[k]}, expected {wanted[plan.stream][k]}")
        zero, one = (wanted[p.stream] for p in plans)
        should = [k for k in range(count) if zero[k] != one[k]]
        seen_zero, seen_one = ([(i, q) for _, i, q in env.duc.samples[p.stream][:count]] for p in plans)
        did = [k for k in range(min(len(seen_zero), len(seen_one))) if seen_zero[k] != seen_one[k]]
        cocotb.log.info(f"phase 1 against phase 0: {len(did)} of {count} outputs differ, upfirdn has {len(should)}")
        if did != should:
            faults.append(f"outputs of phase 0 and 1 differ at {len(did)} places, upfirdn at {len(should)}")
        if len(should) < 0.9 * count:
            faults.append(f"setup: phase 1 changes only {len(should)} of {count} outputs")
        return faults

    await bench.finish(checks=[upfirdn_faults], pcap="phase_side_by_side.pcap")


P_REFUSALS = 2304
REFUSAL_EARLY = 4000
REFUSAL_LATE = 2148


def refusal_config(L, M, coef_set, phase, arm):
    return StreamConfig(rate=0, packing=PACK_16, L=L, M=M, coef_set=coef_set, K=0, early=REFUSAL_EARLY,
                        late=REFUSAL_LATE, ta=200, arm=arm, phase=phase)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_phase_refusals(dut):
    """Enables and arms whose phase is not below M, or whose set and phase need more than 48 taps, are refused.

    The phase at those limits, M - 1 and T + phase = 48, is taken, CFG and PENDING_CFG read the phase back
    whatever the outcome, and a taken phase switch shows its phase in CFG."""
    period = P_REFUSALS
    env, first, faults = await bring_up(dut, period)
    sets = {0: design_taps(3, 2, 47), 1: design_taps(2, 3, 46), 2: design_taps(3, 2, 48), 3: design_taps(1, 8, 24),
            4: design_taps(5, 4, 46)}
    for coef_set, taps in sets.items():
        await env.set_coefficients(coef_set, taps)
    views = idle_views()
    arm = (await env.frame_now() + 4) & 0xFFFF

    async def try_enable(stream, cfg, refused, what):
        context = await settle(env)
        running = [(v.cfg, v.pending if v.armed else None) for s, v in views.items() if s != stream and v.running]
        reasons = enable_refusals(cfg, tap_counts(env), env.period, context.frame, running)
        wanted = [switch.REFUSE_PHASE] if refused else []
        if reasons != wanted:
            raise AssertionError(f"enable of stream {stream} {what}: the model gives {reasons or 'accepted'}")
        cocotb.log.info(f"enable of stream {stream} {what}: {'refused for ' + reasons[0] if reasons else 'accepted'}")
        await env.configure(stream, cfg)
        await env.enable(stream, cfg, refused=refused)
        views[stream].cfg = cfg
        if not refused:
            views[stream].running = True
            views[stream].status = 0
        return await view_faults(env, stream, views[stream], f"after the enable {what}")

    async def try_phase_arm(stream, pending, refused, what):
        await set_pending(env, views, stream, pending)
        context = await settle(env)
        frame = (context.frame + 3) & 0xFFFF
        reasons = expected_refusals(env, views, stream, frame, context)
        if reasons != ([switch.REFUSE_PHASE] if refused else []):
            raise AssertionError(f"stream {stream} {what}: the model gives {reasons or 'accepted'}")
        return frame, await try_arm(env, views, stream, frame, context, refused, what)

    # enables
    faults += await try_enable(1, refusal_config(3, 2, 2, 1, arm), True, "with 48 taps at phase 1")
    faults += await try_enable(1, refusal_config(3, 2, 0, 2, arm), True, "at phase 2 with M = 2")
    faults += await try_enable(5, refusal_config(1, 1, 3, 1, arm), True, "at phase 1 with M = 1")
    faults += await try_enable(1, refusal_config(3, 2, 0, 1, arm), False, "with 47 taps at phase 1 and M = 2")
    faults += await try_enable(3, refusal_config(1, 8, 3, 7, arm), False, "at phase 7 with M = 8")
    faults += await try_enable(4, refusal_config(5, 4, 4, 2, arm), False, "with 46 taps at phase 2")
    faults += await try_enable(2, refusal_config(2, 3, 1, 2, arm), False, "with 46 taps at phase 2 and M = 3")

    # arms, once the arm frame has started
    await env.wait_radio(frame_pulse(first, period, arm) + AFTER_PULSE)
    _, found = await try_phase_arm(1, PendingConfig(0, 3, 2, 0, 0x1F000, phase=2), True, "arm at phase 2 with M = 2")
    faults += found
    _, found = await try_phase_arm(1, PendingConfig(0, 3, 2, 2, 0x1F000, phase=1), True, "arm with 48 taps at phase 1")
    faults += found
    _, found = await try_phase_arm(1, PendingConfig(0, 1, 1, 3, 0x1F000, phase=1), True, "arm at phase 1 with M = 1")
    faults += found
    frame, found = await try_phase_arm(2, PendingConfig(0, 3, 2, 0, 0x1E000, phase=1), False,
                                       "arm with 47 taps at phase 1 and M = 2")
    faults += found
    await wait_taken(env, views, 2, first, frame, faults)
    report(env, faults)
