import random
import sys
from fractions import Fraction

# Heavy imports with cocotb's assertion rewriting off, as in test_top.
_rewriters = [hook for hook in sys.meta_path if type(hook).__name__ == "AssertionRewritingHook"]
for _hook in _rewriters:
    sys.meta_path.remove(_hook)
import scapy.all  # noqa: E402, F401
import scipy.signal  # noqa: E402, F401
sys.meta_path[:0] = _rewriters

import cocotb  # noqa: E402

import regs  # noqa: E402
from ecpri import PACK_16, IqMessage  # noqa: E402
from playout import StreamConfig  # noqa: E402
from resampler import GAIN_UNITY  # noqa: E402
from stimulus import EARLY, LATE, US, StreamPlan, compare_outputs, program_stream  # noqa: E402
from test_top import P, bring_up, end_of_frames, log_model, report, schedule_plan  # noqa: E402

STREAM = 2
TAPS = (131071, 4, 1)
TA = 300
SATURATED = 10

# Three inputs (oldest first) whose output at the third is v / 2^34 given in the name, at unity gain
IN_RANGE = {
    "-32768.4": (3, -21300, -32768),
    "-32768.5": (0, -24576, -32768),
    "-32768.5 + 2^-17": (1, -24576, -32768),
    "-32768 - 2^-17": (-1, -8192, -32768),
    "32767.3": (1, 18022, 32767),
}
OUT_OF_RANGE = {
    "32767.5": (3, 24575, 32767),
    "32767.5 + 2^-17": (4, 24575, 32767),
    "-32769": (-32768, -32768, -32768),
}


def nearest(value):
    """The multiple of 2^-17 nearest to a decimal value, the finest step a unity-gain output takes."""
    return Fraction(round(Fraction(value) * (1 << 17)), 1 << 17)


TARGETS = {
    "-32768.4": nearest("-32768.4"),
    "-32768.5": Fraction(-65537, 2),
    "-32768.5 + 2^-17": Fraction(-65537, 2) + Fraction(1, 1 << 17),
    "-32768 - 2^-17": -32768 - Fraction(1, 1 << 17),
    "32767.3": nearest("32767.3"),
    "32767.5": Fraction(65535, 2),
    "32767.5 + 2^-17": Fraction(65535, 2) + Fraction(1, 1 << 17),
    "-32769": Fraction(-32769),
}


def rounded(y, gain):
    """v / 2^34 rounded half to even (Python's own rule for Fractions), saturated, and whether it was."""
    value = round(Fraction(y * gain, 1 << 34))
    clipped = max(-32768, min(32767, value))
    return clipped, clipped != value


def filtered(samples):
    """The stream's output before gain: the three taps over the inputs, from zero history."""
    return [sum(tap * samples[n - k] for k, tap in enumerate(TAPS) if n - k >= 0) for n in range(len(samples))]


def case_samples(cases):
    """Each case on I with Q = 0, then each on Q with I = 0, every case followed by two zeros so that the
    next one starts from zero history."""
    samples = []
    for channel in (0, 1):
        for triple in cases.values():
            for value in list(triple) + [0, 0]:
                samples.append((value, 0) if channel == 0 else (0, value))
    return samples


def target_faults(cases):
    """The cases must give exactly the outputs their names say."""
    faults = []
    for name, (oldest, middle, newest) in cases.items():
        y = TAPS[0] * newest + TAPS[1] * middle + TAPS[2] * oldest
        value = Fraction(y * GAIN_UNITY, 1 << 34)
        if value != TARGETS[name]:
            faults.append(f"case {name}: gives {float(value)}")
    return faults


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_round_then_saturate(dut):
    """Outputs next to full scale are rounded once, half to even, then saturated and counted: a value that
    rounds to -32,768 is in range, and the counter and interrupt see only the samples past it."""
    env, first, faults = await bring_up(dut, P)
    faults += target_faults(IN_RANGE) + target_faults(OUT_OF_RANGE)
    rng = random.Random(19)
    arm = await env.frame_now() + 2

    # One stream at 1/1 from 122.88 Msps through the three taps, at unity gain, K 0 and phase 0
    await env.set_coefficients(3, list(TAPS))
    cfg = StreamConfig(rate=0, packing=PACK_16, L=1, M=1, coef_set=3, K=0, early=EARLY, late=LATE, ta=TA, arm=arm,
                       gain=GAIN_UNITY)
    plan = StreamPlan(STREAM, cfg, 1, 0x0B02, 4, 64)
    await program_stream(env, plan)
    await env.write(regs.IRQ_ENABLE, regs.IRQ_SATURATION)

    # the in-range cases open the arm frame, the saturating ones the next
    quiet = case_samples(IN_RANGE)
    loud = case_samples(OUT_OF_RANGE)
    messages = [IqMessage(plan.eaxc_id, 0, arm, 0, len(quiet), PACK_16, quiet),
                IqMessage(plan.eaxc_id, 1, arm + 1, 0, len(loud), PACK_16, loud)]
    cocotb.start_soon(env.send_at(schedule_plan(plan, messages, first, P, rng, lead=int(40 * US))))

    # expected from the rule itself, independent of the model
    expected = []
    saturations = []
    for samples in (quiet, loud):
        outputs = [rounded(y, GAIN_UNITY) for y in filtered([i for i, _ in samples] + [0, 0])]
        outputs_q = [rounded(y, GAIN_UNITY) for y in filtered([q for _, q in samples] + [0, 0])]
        expected.append([(i, q) for (i, _), (q, _) in zip(outputs, outputs_q)])
        saturations.append(sum(1 for (_, si), (_, sq) in zip(outputs, outputs_q) if si or sq))
    if saturations[0] != 0:
        faults.append(f"the in-range cases saturate {saturations[0]} samples")
    cocotb.log.info(f"expected saturated samples: {saturations[0]} in the arm frame, {saturations[1]} in the next")

    # after the in-range message has played: nothing counted, no interrupt
    pulse = first + arm * P
    await env.wait_radio(pulse + P // 2)
    count = await env.read_counter(regs.stream_counter(STREAM, SATURATED))
    irq = await env.read(regs.IRQ_STATUS)
    if count != saturations[0]:
        faults.append(f"SATURATED {count} after the in-range cases, expected {saturations[0]}")
    if irq != 0:
        faults.append(f"IRQ_STATUS {irq:#x} after the in-range cases, expected 0")
    if str(dut.irq_o.value) != "0":
        faults.append("irq_o high after the in-range cases")

    # after the saturating message has played
    await env.wait_radio(pulse + P + P // 2)
    count = await env.read_counter(regs.stream_counter(STREAM, SATURATED))
    irq = await env.read(regs.IRQ_STATUS)
    if count != sum(saturations):
        faults.append(f"SATURATED {count} after the saturating cases, expected {sum(saturations)}")
    if irq != regs.IRQ_SATURATION:
        faults.append(f"IRQ_STATUS {irq:#x} after the saturating cases, expected SATURATION alone")
    if str(dut.irq_o.value) != "1":
        faults.append("irq_o low with SATURATION set and enabled")

    # every strobe against the model, and the model and the hardware against the rule
    await env.wait_radio(end_of_frames(first, P, cfg, 2))
    model = env.model()
    faults += model.warnings
    faults += compare_outputs(env, model, STREAM, 2)
    log_model(model)
    model_out = model.outputs(STREAM, 2)
    got = env.duc.samples[STREAM]
    n_out = cfg.n_out(P)
    for rel, want in enumerate(expected):
        start = rel * n_out
        model_values = [(s.i, s.q) for s in model_out[start:start + len(want)]]
        seen = [(i, q) for _, i, q in got[start:start + len(want)]]
        if model_values != want:
            faults.append(f"frame +{rel}: the model gives {model_values}, the rule {want}")
        for k, (value, wanted) in enumerate(zip(seen, want)):
            if value != wanted:
                faults.append(f"frame +{rel} sample {k}: sent {value}, the rule gives {wanted}")
    if model.stream_counters(STREAM)[SATURATED] != sum(saturations):
        faults.append(f"the model counts {model.stream_counters(STREAM)[SATURATED]} saturated samples, "
                      f"the rule {sum(saturations)}")
    counters = await env.stream_counters(STREAM)
    if counters[9] or counters[11]:
        faults.append(f"last-guard zeros {counters[9]}, alignment errors {counters[11]}")
    report(env, faults)
