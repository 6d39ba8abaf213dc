"""Aligner unit tests on the aligner and time base, with the resampler played by the testbench."""

import random

import cocotb

import resampler as model
from align_harness import (CFG_W, CPS, D_ALIGN, EVENT_ALIGN_ERROR, EVENT_ARM_MISSED, EVENT_LAST_GUARD,
                           EVENT_SATURATED, NUM_STREAMS, AlignBench, StreamSource, pack_cfg)

FIRST_PULSE = 200


def model_sequence(rng, interp, decim, count, scale=20000):
    """Exact resampler outputs of random input through random taps."""
    taps = [rng.randint(-8000, 8000) for _ in range(rng.choice([12, 24, 48]))]
    n_in = count * decim // interp + 64
    x_i = [rng.randint(-scale, scale) for _ in range(n_in)]
    x_q = [rng.randint(-scale, scale) for _ in range(n_in)]
    y_i = [int(v) for v in model.upfirdn_int64(taps, x_i, interp, decim, count)]
    y_q = [int(v) for v in model.upfirdn_int64(taps, x_q, interp, decim, count)]
    return y_i, y_q


def make_source(rng, index, rate, interp, decim, delay_drop, ta, period, frames, gain=0x20000,
                arm=2, lead=None, sums=None):
    cadence = decim * CPS[rate]
    n_out = period * interp // cadence
    count = (frames + 2) * n_out + delay_drop + 64
    y_i, y_q = sums(count) if sums else model_sequence(rng, interp, decim, count)
    return StreamSource(index, rate, interp, decim, delay_drop, ta, gain, arm, y_i, y_q, period,
                        lead=lead)


async def start_streams(bench, frames, run_at=FIRST_PULSE + 20, pulses=None):
    """Pulses every period from FIRST_PULSE, streams enabled after frame 0 starts."""
    if pulses is None:
        pulses = [FIRST_PULSE + n * bench.period for n in range(frames + 3)]
    bench.pulse_at = set(pulses)
    bench.write_cfg()
    await bench.run_until(run_at)
    for s in bench.streams:
        bench.set_run(s, 1)
    return pulses


def frame_span(bench, stream, frame):
    src = bench.streams[stream]
    start = bench.timing.pulses[frame] + src.ta + D_ALIGN
    return start, start + bench.period - 1


@cocotb.test()
async def test_rounding(dut):
    """Single rounding at gains around unity against the integer rule and float64."""
    rng = random.Random(11)
    period = 1024
    frames = 3
    gains = [0x20000, 0x1FFFF, 0x20001, 0x08000, 0x3FFFF, 0x00001, 0x2A3C5, 0x15555]

    def sums_for(gain):
        zeros = (gain & -gain).bit_length() - 1
        tie_step = 1 << (33 - zeros)
        tie_limit = (1 << 38) // tie_step

        def build(count):
            values = []
            for n in range(count):
                kind = n % 4
                if kind == 0:
                    # y x g lands exactly half way between two outputs
                    values.append((2 * rng.randint(-tie_limit // 2, tie_limit // 2 - 1) + 1)
                                  * tie_step)
                elif kind == 1:
                    values.append(rng.randint(-(1 << 34), 1 << 34))
                elif kind == 2:
                    values.append(rng.randint(-(1 << 30), 1 << 30))
                else:
                    values.append(rng.choice([1 << 33, -(1 << 33), 3 << 33, -(3 << 33),
                                              (1 << 33) + 1, -(1 << 33) - 1, 0, -1,
                                              (1 << 39) - 1, -(1 << 39)]))
            return values, [-v if v != -(1 << 39) else v for v in values]
        return build

    bench = AlignBench(dut, 11, period)
    for s, gain in enumerate(gains):
        bench.add_stream(make_source(rng, s, 2, 4, 1, 0, 5 * s, period, frames, gain=gain,
                                     sums=sums_for(gain)))
    bench.max_cycles = FIRST_PULSE + (frames + 2) * period + 500
    await bench.start()
    await start_streams(bench, frames)
    await bench.run_until(FIRST_PULSE + (frames + 1) * period + 200)
    assert not bench.violations, bench.violations[0]

    for s, gain in enumerate(gains):
        bench.check_stream(s, [2, 3], frame_span(bench, s, 2)[0], frame_span(bench, s, 3)[1],
                           exact_after=0, log=dut._log)
        # One rounding keeps every output within half an LSB of the float64 product
        src = bench.streams[s]
        expected = bench.expected(s, [2, 3])
        checked = 0
        for cycle, i_val, _, _, _ in bench.strobes[s]:
            want = expected.get(cycle)
            if want is None:
                continue
            y = src.y_i[(want[3] - src.arm) * src.n_out + want[4]]
            exact = y * gain / 2.0**34
            if -32768 <= exact <= 32767:
                assert abs(i_val - exact) <= 0.5 + 1e-6, f"stream {s}: {i_val} against {exact}"
                checked += 1
        assert checked > 150, f"stream {s}: only {checked} samples compared with float64"


@cocotb.test()
async def test_saturation(dut):
    """Sums far outside 16 bits saturate after the gain, and each saturated sample is counted."""
    rng = random.Random(12)
    period = 1024
    frames = 2

    def big(count):
        values = [rng.choice([1, -1]) * rng.randint(1 << 32, (1 << 39) - 1)
                  if rng.random() < 0.3 else rng.randint(-(1 << 31), 1 << 31)
                  for _ in range(count)]
        return values, [v // 3 for v in values]

    bench = AlignBench(dut, 12, period)
    bench.add_stream(make_source(rng, 0, 0, 1, 1, 0, 0, period, frames, gain=0x3FFFF, sums=big))
    bench.add_stream(make_source(rng, 5, 0, 1, 1, 0, 40, period, frames, gain=0x00800, sums=big))
    bench.max_cycles = FIRST_PULSE + (frames + 2) * period + 500
    await bench.start()
    await start_streams(bench, frames)
    await bench.run_until(FIRST_PULSE + 3 * period + 200)
    for s in (0, 5):
        bench.check_stream(s, [2], *frame_span(bench, s, 2), exact_after=0, log=dut._log)
        want = bench.expected(s, [2])
        count = sum(1 for c in want if want[c][2])
        counted = len([c for c in bench.events[s][EVENT_SATURATED]
                       if frame_span(bench, s, 2)[0] <= c <= frame_span(bench, s, 2)[1]])
        assert counted == count, f"stream {s}: {counted} saturation events, model {count}"
    assert len(bench.events[0][EVENT_SATURATED]) > 50


@cocotb.test()
async def test_cadence(dut):
    """Strobe cycles of several ratios, rates and timing advances on one time base."""
    rng = random.Random(13)
    period = 1536
    frames = 3
    plans = [(0, 3, 2, 0), (1, 1, 1, 100), (1, 8, 1, 37), (2, 2, 3, 500),
             (0, 5, 4, 13), (2, 7, 6, 1300), (0, 4, 1, 1), (1, 5, 8, 250)]
    bench = AlignBench(dut, 13, period)
    for s, (rate, interp, decim, ta) in enumerate(plans):
        bench.add_stream(make_source(rng, s, rate, interp, decim, 0, ta, period, frames))
    bench.max_cycles = FIRST_PULSE + (frames + 3) * period + 500
    await bench.start()
    await start_streams(bench, frames)
    await bench.run_until(FIRST_PULSE + (frames + 2) * period + 100)
    assert not bench.violations, bench.violations[0]
    for s in range(NUM_STREAMS):
        first = frame_span(bench, s, 2)[0]
        last = frame_span(bench, s, 3)[1]
        assert not [t for t in bench.strobes[s] if t[0] < first], f"stream {s}: strobe before arm"
        guards = bench.check_stream(s, [2, 3], first, last, exact_after=0, log=dut._log)
        assert guards == 0
        for kind in (EVENT_ALIGN_ERROR, EVENT_LAST_GUARD, EVENT_ARM_MISSED):
            assert not bench.events[s][kind], f"stream {s}: unexpected event {kind}"


@cocotb.test()
async def test_delay_drop(dut):
    """Two streams alike but for K: each drops its own K outputs after the first tag."""
    rng = random.Random(14)
    period = 1024
    frames = 2
    bench = AlignBench(dut, 14, period)
    first = make_source(rng, 1, 0, 3, 2, 0, 20, period, frames)
    second = StreamSource(6, 0, 3, 2, 17, 20, 0x20000, 2, first.y_i, first.y_q, period)
    third = StreamSource(3, 1, 1, 1, 63, 0, 0x20000, 2, first.y_i, first.y_q, period)
    for src in (first, second, third):
        bench.add_stream(src)
    bench.max_cycles = FIRST_PULSE + (frames + 3) * period + 500
    await bench.start()
    await start_streams(bench, frames)
    await bench.run_until(FIRST_PULSE + 4 * period + 100)
    for s in (1, 6, 3):
        bench.check_stream(s, [2, 3], frame_span(bench, s, 2)[0], frame_span(bench, s, 3)[1],
                           exact_after=0, log=dut._log)
    one = [t[1] for t in bench.strobes[1]][:40]
    six = [t[1] for t in bench.strobes[6]][:40]
    assert one[17:] == six[:23] and one != six


@cocotb.test()
async def test_early_and_late_pulse(dut):
    """An early pulse flushes to the tag, a late one leaves a gap, each counts an align error."""
    rng = random.Random(15)
    period = 1536
    pulses = [FIRST_PULSE + n * period for n in range(4)]
    early_pulse = pulses[-1] + period - 300
    late_pulse = early_pulse + period + 120
    pulses += [early_pulse, late_pulse, late_pulse + period, late_pulse + 2 * period]
    bench = AlignBench(dut, 15, period)
    plans = [(0, 3, 2, 0, 0), (1, 1, 1, 200, 3), (0, 8, 3, 60, 9), (2, 1, 1, 900, 0)]
    for s, (rate, interp, decim, ta, drop) in enumerate(plans):
        bench.add_stream(make_source(rng, s, rate, interp, decim, drop, ta, period, 8))
    bench.max_cycles = pulses[-1] + period + 500
    await bench.start()
    await start_streams(bench, 8, pulses=pulses)
    await bench.run_until(pulses[-1] + period)
    assert not bench.violations, bench.violations[0]
    for s in range(len(plans)):
        # Frames 2 and 3 untouched, 4 came early, 5 late, 6 on time
        end = frame_span(bench, s, 6)[1]
        guards = bench.check_stream(s, [2, 3, 4, 5, 6], frame_span(bench, s, 2)[0], end,
                                    exact_after=frame_span(bench, s, 5)[0], log=dut._log)
        errors = bench.events[s][EVENT_ALIGN_ERROR]
        assert len(errors) == 2, f"stream {s}: {len(errors)} align errors"
        dut._log.info(f"stream {s}: {guards} guard zeros after the early pulse")


@cocotb.test()
async def test_last_guard_full_load(dut):
    """Eight 3/2 streams fill the engine, a starved stream and an early pulse recover by skips."""
    rng = random.Random(16)
    period = 1536
    pulses = [FIRST_PULSE + n * period for n in range(4)]
    early_pulse = pulses[-1] + period - 800
    pulses += [early_pulse + n * period for n in range(4)]
    bench = AlignBench(dut, 16, period)
    for s in range(NUM_STREAMS):
        bench.add_stream(make_source(rng, s, 0, 3, 2, 0, 30, period, 8, lead=1200))
    # Stream 2 gets no input for 300 cycles in frame 2
    starve = bench.streams[2]
    starve.hold_until = {b: pulses[2] + 900 for b in range(60, 120)}
    bench.max_cycles = pulses[-1] + period + 500
    await bench.start()
    await start_streams(bench, 8, pulses=pulses)
    await bench.run_until(pulses[-1] + period)
    assert not bench.violations, bench.violations[0]
    for s in range(NUM_STREAMS):
        # Skipping the rest of the old frame and the debt takes well under 700 cycles
        guards = bench.check_stream(s, [2, 3, 4, 5, 6], frame_span(bench, s, 2)[0],
                                    frame_span(bench, s, 6)[1],
                                    exact_after=frame_span(bench, s, 4)[0] + 700, log=dut._log)
        assert bench.streams[s].skipped > 0, f"stream {s}: recovered without a skip"
        in_window = [c for c in bench.events[s][EVENT_LAST_GUARD]
                     if frame_span(bench, s, 2)[0] <= c <= frame_span(bench, s, 6)[1]]
        assert len(in_window) == guards > 0
        dut._log.info(f"stream {s}: {guards} guard zeros")
    starved_guards = [c for c in bench.events[2][EVENT_LAST_GUARD] if c < early_pulse]
    assert starved_guards, "stream 2 sent no guard zero while starved"


@cocotb.test()
async def test_run_fall_and_packet_reset(dut):
    """Run fall stops and clears a stream, packet reset silences all at once, restarts are clean."""
    rng = random.Random(17)
    period = 1024
    bench = AlignBench(dut, 17, period)
    for s in range(4):
        bench.add_stream(make_source(rng, s, 0, 1, 1, s, 10 * s, period, 10))
    bench.max_cycles = FIRST_PULSE + 12 * period
    await bench.start()
    await start_streams(bench, 10)
    stop_at = FIRST_PULSE + 2 * period + 300
    await bench.run_until(stop_at)
    bench.set_run(1, 0)
    await bench.run_until(stop_at + 4)
    assert int(dut.fifo_flush_o.value) >> 1 & 1 and int(dut.src_clear_o.value) >> 1 & 1
    await bench.run_until(stop_at + 40)
    assert not int(dut.run_ack_o.value) >> 1 & 1, "run acknowledge still high after the stop"
    late = [t for t in bench.strobes[1] if t[0] > stop_at + 3]
    assert not late, f"stream 1 strobed at {late[0][0]} after run fell at {stop_at}"

    # Restart stream 1 on frame 5
    src = bench.streams[1]
    src.arm = 5
    src.reset()
    bench.write_cfg()
    bench.set_run(1, 1)
    reset_at = FIRST_PULSE + 6 * period + 500
    bench.pkt_reset_cycles = set(range(reset_at, reset_at + 20))
    await bench.run_until(reset_at - 10)
    bench.check_stream(1, [5], *frame_span(bench, 1, 5), exact_after=0, log=dut._log)
    await bench.run_until(reset_at + 30)
    for s in range(4):
        bench.set_run(s, 0)
    await bench.run_until(reset_at + 80)
    assert int(dut.run_ack_o.value) == 0, "acknowledge left high after packet reset"
    assert not bench.violations, bench.violations[0]
    after = [t for s in range(4) for t in bench.strobes[s] if reset_at < t[0] <= reset_at + 80]
    assert not after, f"strobe at {after[0][0]} during or after the packet reset"

    # Everyone restarts on frame 9
    for s in range(4):
        bench.streams[s].arm = 9
        bench.streams[s].reset()
    bench.write_cfg()
    for s in range(4):
        bench.set_run(s, 1)
    await bench.run_until(FIRST_PULSE + 10 * period + 200)
    for s in range(4):
        bench.check_stream(s, [9], *frame_span(bench, s, 9), exact_after=0, log=dut._log)


@cocotb.test()
async def test_arm_missed(dut):
    """A run that comes after its arm frame started pulses arm missed and never strobes."""
    rng = random.Random(18)
    period = 1024
    bench = AlignBench(dut, 18, period)
    bench.add_stream(make_source(rng, 0, 0, 1, 1, 0, 0, period, 3, arm=0))
    bench.add_stream(make_source(rng, 4, 0, 1, 1, 0, 0, period, 3, arm=0xFFF0))
    bench.add_stream(make_source(rng, 7, 0, 1, 1, 0, 0, period, 3, arm=1))
    bench.max_cycles = FIRST_PULSE + 5 * period
    await bench.start()
    await start_streams(bench, 3)
    await bench.run_until(FIRST_PULSE + 4 * period)
    for s in (0, 4):
        assert len(bench.events[s][EVENT_ARM_MISSED]) == 1, f"stream {s}: arm missed not seen once"
        assert not bench.strobes[s], f"stream {s}: strobed after a missed arm"
        assert int(dut.run_ack_o.value) >> s & 1
    assert not bench.events[7][EVENT_ARM_MISSED]
    bench.check_stream(7, [1, 2], frame_span(bench, 7, 1)[0], frame_span(bench, 7, 2)[1],
                       exact_after=0, log=dut._log)

    # The shadow keeps the configuration of the run rise while the registers change
    captured = int(dut.shadow_cfg_o.value)
    bench.streams[7].gain = 0x1234
    bench.write_cfg()
    await bench.run_until(bench.cycle + 10)
    assert int(dut.shadow_cfg_o.value) == captured, "shadow followed a configuration write"
    assert (captured >> (CFG_W * 7)) & ((1 << CFG_W) - 1) == pack_cfg(
        dict(bench.streams[7].cfg(), gain=0x20000)), "shadow differs from the enabled configuration"
