"""Aligner unit tests on the aligner and time base, with the resampler played by the testbench."""

import random
from fractions import Fraction

import cocotb
from cocotb.triggers import FallingEdge

import resampler as model
from align_harness import (CFG_W, CLEAR_CYCLES, CPS, D_ALIGN, EVENT_ALIGN_ERROR, EVENT_ARM_MISSED,
                           EVENT_LAST_GUARD, EVENT_SATURATED, EVENT_SWITCH_TAKEN, GRANT_LATENCY,
                           NUM_STREAMS, AlignBench, ArmDropper, StopSequence, StreamSource, ceil_div,
                           pack_cfg)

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


async def run_gain_streams(dut, seed, rng, gains, sums_for, period, frames):
    """One stream at 2/4 per gain, with sums_for(stream, gain) building its sums, run to the end."""
    bench = AlignBench(dut, seed, period)
    for s, gain in enumerate(gains):
        bench.add_stream(make_source(rng, s, 2, 4, 1, 0, 5 * s, period, frames, gain=gain,
                                     sums=sums_for(s, gain)))
    bench.max_cycles = FIRST_PULSE + (frames + 2) * period + 500
    await bench.start()
    await start_streams(bench, frames)
    await bench.run_until(FIRST_PULSE + (frames + 1) * period + 200)
    assert not bench.violations, bench.violations[0]
    return bench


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

    bench = await run_gain_streams(dut, 11, rng, gains, lambda s, gain: sums_for(gain), period,
                                   frames)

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


def rounded_and_saturated(y, gain):
    """v / 2**34 by exact fractions: nearest integer with ties to even, then saturated."""
    value = round(Fraction(y * gain, 1 << 34))
    return min(max(value, -32768), 32767), not -32768 <= value <= 32767


@cocotb.test()
async def test_saturation_bounds(dut):
    """Results on both sides of every rounding and saturation bound, ties included."""
    rng = random.Random(25)
    period = 1024
    frames = 3
    # The odd gains divide a bound shifted by one to three units of 2**-34, so those exact
    # products occur (for example 1917 gives -32,768.5 + 2**-34 and 65537 gives -32,768 - 2**-33)
    gains = [0x20000, 1917, 2491, 65537, 1813, 128551, 1727, 0x3FFFF]
    bounds = [-32770, -32769.5, -32769, -32768.5, -32768, -32767.5, -32767, -32766.5,
              32766.5, 32767, 32767.5, 32768, 32768.5]

    def sums_for(stream, gain):
        table = []
        for bound in bounds:
            target = int(bound * 2) << 33
            table += [target // gain + j for j in range(-2, 3)]
            table += [(target + rng.randint(-(1 << 34), 1 << 34)) // gain for _ in range(2)]
        assert all(-(1 << 39) <= y < 1 << 39 for y in table)

        def build(count):
            values = [table[n % len(table)] for n in range(count)]
            rng.shuffle(values)
            # One lane carries the bounds and the other stays small, so the saturation flag of a
            # strobe belongs to a single sample
            small = [rng.randint(-(1 << 20), 1 << 20) for _ in range(count)]
            return (values, small) if stream % 2 == 0 else (small, values)
        return build

    bench = await run_gain_streams(dut, 25, rng, gains, sums_for, period, frames)

    errors = []
    in_range_below = 0
    for s, gain in enumerate(gains):
        src = bench.streams[s]
        first, last = frame_span(bench, s, 2)[0], frame_span(bench, s, 3)[1]
        want = {c: w for c, w in bench.expected(s, [2, 3]).items() if first <= c <= last}
        seen = [t for t in bench.strobes[s] if first <= t[0] <= last]
        assert sorted(t[0] for t in seen) == sorted(want), f"stream {s}: strobe cycles differ"
        saturated = 0
        for cycle, i_val, q_val, _, sat in seen:
            frame, k = want[cycle][3:]
            index = src.frame_base(frame) + k
            i_want, i_sat = rounded_and_saturated(src.y_i[index], gain)
            q_want, q_sat = rounded_and_saturated(src.y_q[index], gain)
            if (i_val, q_val, sat) != (i_want, q_want, i_sat or q_sat):
                errors.append(f"stream {s} output {k} of frame {frame}: {i_val},{q_val} flag {sat},"
                              f" expected {i_want},{q_want} flag {i_sat or q_sat}")
            saturated += i_sat or q_sat
            y = src.y_i[index] if s % 2 == 0 else src.y_q[index]
            in_range_below += (y * gain < -(1 << 49)) and not (i_sat or q_sat)
        counted = len([c for c in bench.events[s][EVENT_SATURATED] if first <= c <= last])
        if counted != saturated:
            errors.append(f"stream {s}: {counted} saturation events, expected {saturated}")
    for line in errors[:10]:
        dut._log.error(line)
    assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"
    # Products below -32,768 that still round into range
    assert in_range_below > 100, f"only {in_range_below} results rounded up to -32,768"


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
async def test_run_acknowledge_stop_sequence(dut):
    """The run acknowledge follows every move of the stop sequence at every clock, and once high
    it stays high until the stream is idle again."""
    rng = random.Random(26)
    period = 1024
    bench = AlignBench(dut, 26, period)
    # Stream 1 is stopped while armed, stream 2 misses its arm, stream 5 keeps its run through a
    # packet reset, streams 6 and 7 never run
    arms = [2, 5, 0, 2, 2, 2]
    for s, arm in enumerate(arms):
        bench.add_stream(make_source(rng, s, 0, 1, 1, 0, 10 * s, period, 8, arm=arm))
    bench.max_cycles = FIRST_PULSE + 9 * period
    await bench.start()
    model = StopSequence(bench)
    pulses = await start_streams(bench, 8)

    # Stops from run, armed and missed, and stream 3 runs again while it clears
    stop_at = pulses[3] + 300
    await bench.run_until(stop_at)
    strobes_before_stop = len(bench.strobes[0])
    for s in range(4):
        bench.set_run(s, 0)
    await bench.run_until(stop_at + 5)
    src = bench.streams[3]
    src.arm = 6
    src.reset()
    bench.write_cfg()
    bench.set_run(3, 1)

    # Stream 1 armed again for frame 5
    await bench.run_until(pulses[4] + 200)
    bench.set_run(1, 1)

    # Packet reset with streams running, all runs but stream 5's dropped inside it
    reset_at = pulses[6] + 400
    bench.pkt_reset_cycles = set(range(reset_at, reset_at + 20))
    await bench.run_until(reset_at + 10)
    for s in range(5):
        bench.set_run(s, 0)
    await bench.run_until(reset_at + 200)
    bench.set_run(5, 0)
    await bench.run_until(reset_at + 200 + 2 * CLEAR_CYCLES)

    for line in bench.violations[:10]:
        dut._log.error(line)
    assert not bench.violations, f"{len(bench.violations)} violations, first: {bench.violations[0]}"
    assert model.checked > 6 * period

    # Every move of the sequence was taken
    assert strobes_before_stop > 0, "stream 0 never ran before its stop"
    assert {("idle", "armed"), ("armed", "run"), ("run", "clear"), ("clear", "idle")} \
        <= model.move_kinds(0)
    assert ("armed", "clear") in model.move_kinds(1) and ("armed", "run") in model.move_kinds(1)
    assert {("idle", "missed"), ("missed", "clear")} <= model.move_kinds(2)
    assert ("missed", "clear") in model.move_kinds(5)
    assert not bench.strobes[1][:1] or bench.strobes[1][0][0] > pulses[5], "stream 1 strobed armed"
    assert not bench.strobes[2], "stream 2 strobed after a missed arm"
    for s in (6, 7):
        assert not model.moves[s], f"stream {s} left idle without a run"

    # Stream 3 went idle for exactly one cycle between its stop and the new arm
    moves = model.moves[3]
    back = [n for n, move in enumerate(moves) if move[1:] == ("clear", "idle")]
    assert back and moves[back[0] + 1][1:] == ("idle", "armed")
    assert moves[back[0] + 1][0] == moves[back[0]][0] + 1
    assert [m for m in moves if m[1:] == ("armed", "run") and m[0] > pulses[6]]

    # No strobe outside the model's run state
    for s in range(NUM_STREAMS):
        runs = [m[0] for m in model.moves[s] if m[2] == "run"]
        ends = [m[0] for m in model.moves[s] if m[1] == "run"]
        for cycle, *_ in bench.strobes[s]:
            assert any(start <= cycle <= end + 4 for start, end in zip(runs, ends + [cycle])), \
                f"stream {s}: strobe at {cycle} outside a run"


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


# Hitless switching

SWITCH_FRAME = 4


def switch_source(rng, index, old, new, delay_drop, ta, period, frames):
    """A stream whose stand-in outputs cover enough frames at the larger of its two ratios."""
    rate, interp, decim, gain = old
    most = max(period * L // (M * CPS[r]) for r, L, M, _ in (old, new))
    count = (frames + 2) * most + delay_drop + 64
    y_i, y_q = model_sequence(rng, interp, decim, count)
    return StreamSource(index, rate, interp, decim, delay_drop, ta, gain, 2, y_i, y_q, period)


def plan_switch(bench, stream, frame, new):
    """Puts a switch in the stand-in's plan and on the aligner's switch inputs."""
    rate, interp, decim, gain = new
    bench.streams[stream].add_switch(frame, rate, interp, decim, gain, coef_set=stream)
    bench.set_switch(stream, frame, {"rate": rate, "interp": interp, "decim": decim,
                                     "coef_set": stream, "gain": gain})


def first_strobe(bench, stream, frame):
    return bench.timing.pulses[frame] + bench.streams[stream].ta + D_ALIGN


def due_strobes(rate, interp, decim):
    return ceil_div(GRANT_LATENCY * interp, decim * CPS[rate])


def credit_of(dut, stream):
    return dut.u_align.g_stream[stream].u_stream.u_credit


class CreditProbe:
    """Samples the credit's outputs in flight and due strobes of some streams every cycle."""

    def __init__(self, bench, streams):
        self.bench = bench
        self.streams = streams
        self.inflight = {s: [] for s in streams}
        self.due = {s: {} for s in streams}
        bench.probes.append(self)

    def __call__(self):
        run = self.bench.read("src_run_o")
        for s in self.streams:
            unit = credit_of(self.bench.dut, s)
            self.due[s][self.bench.cycle] = int(unit.due_q.value)
            if run >> s & 1:
                self.inflight[s].append((self.bench.cycle, int(unit.inflight_q.value)))

    def check_inflight(self, stream):
        cycles = [c for c, _ in self.inflight[stream]]
        want = self.bench.inflight_model(stream, cycles)
        wrong = [(c, seen, w) for (c, seen), w in zip(self.inflight[stream], want) if seen != w]
        assert not wrong, f"stream {stream}: outputs in flight differ from the notices, first" \
                          f" (cycle, seen, model) {wrong[0]}, {len(wrong)} cycles"
        assert len(cycles) > 1000


def check_switch_taken(bench, stream, arm_cycle, new):
    """One event, the shadow and the armed state change on its cycle, and the new fields."""
    taken = bench.events[stream][EVENT_SWITCH_TAKEN]
    assert len(taken) == 1, f"stream {stream}: switch taken {len(taken)} times"
    changed = [c for c in bench.shadow_changes[stream] if c > arm_cycle]
    assert changed == taken, f"stream {stream}: shadow changed on {changed}, event on {taken}"
    changes = [change for change in bench.armed_changes[stream] if change[0] > arm_cycle]
    assert len(changes) == 2 and changes[0][1] == 1 and changes[1] == (taken[0], 0), \
        f"stream {stream}: armed state changed {changes}, event on {taken[0]}"
    assert arm_cycle < changes[0][0] <= arm_cycle + 2, f"stream {stream}: armed late, {changes}"
    shadow = bench.shadow_of(stream)
    rate, interp, decim, gain = new
    assert (shadow["rate"], shadow["interp"], shadow["decim"], shadow["coef_set"], shadow["gain"]) \
        == (rate, interp, decim, stream, gain), f"stream {stream}: shadow after the switch {shadow}"
    return taken[0]


# Stream: old (rate, L, M, gain), new (rate, L, M, gain), K, TA
SWITCH_PLANS = [
    ((2, 4, 1, 0x20000), (0, 3, 2, 0x18000), 3, 500),
    ((0, 3, 2, 0x20000), (1, 3, 1, 0x2A000), 0, 100),
    ((1, 1, 1, 0x1C000), (1, 1, 1, 0x24000), 5, 300),
    ((0, 2, 3, 0x20000), (2, 8, 1, 0x10000), 2, 40),
    ((2, 7, 6, 0x20000), (0, 5, 4, 0x30000), 7, 900),
    ((0, 1, 2, 0x20000), (0, 8, 3, 0x20000), 1, 0),
]


@cocotb.test()
async def test_switch_cadence_gain_credit(dut):
    """Six streams switch at frame S: spacing from the first strobe of S, gain per block, credit."""
    rng = random.Random(21)
    period = 1536
    frames = 5
    bench = AlignBench(dut, 21, period)
    for s, (old, new, drop, ta) in enumerate(SWITCH_PLANS):
        bench.add_stream(switch_source(rng, s, old, new, drop, ta, period, frames))
    bench.max_cycles = FIRST_PULSE + (frames + 3) * period
    await bench.start()
    bench.watch_shadow = True
    probe = CreditProbe(bench, list(range(len(SWITCH_PLANS))))
    ArmDropper(bench)
    pulses = await start_streams(bench, frames)
    await bench.run_until(pulses[2] + 300)
    for s, (_, new, _, _) in enumerate(SWITCH_PLANS):
        plan_switch(bench, s, SWITCH_FRAME, new)
    arm_cycle = pulses[2] + 310
    await bench.run_until(arm_cycle)
    for s in range(len(SWITCH_PLANS)):
        bench.set_arm(s, 1)
    await bench.run_until(pulses[frames + 1] + period)
    assert not bench.violations, bench.violations[0]

    for s, (old, new, drop, ta) in enumerate(SWITCH_PLANS):
        src = bench.streams[s]
        first = frame_span(bench, s, 2)[0]
        last = frame_span(bench, s, SWITCH_FRAME + 1)[1]
        guards = bench.check_stream(s, [2, 3, SWITCH_FRAME, SWITCH_FRAME + 1], first, last,
                                    exact_after=0, log=dut._log)
        assert guards == 0, f"stream {s}: {guards} guard zeros"
        assert not bench.events[s][EVENT_ALIGN_ERROR]

        # Taken at the first strobe of S, with the shadow and armed state on the event cycle
        start = first_strobe(bench, s, SWITCH_FRAME)
        taken = check_switch_taken(bench, s, arm_cycle, new)
        assert start <= taken <= start + 3, f"stream {s}: taken on {taken}, first strobe {start}"

        # Strobes of S - 1 after the pulse of S keep the old spacing
        want = bench.expected(s, [SWITCH_FRAME - 1])
        after_pulse = [c for c in want if c > bench.timing.pulses[SWITCH_FRAME]]
        if ta >= 100:
            assert len(after_pulse) >= ta // (old[2] * CPS[old[0]]), \
                f"stream {s}: {len(after_pulse)} strobes of S - 1 after the pulse of S"

        # The last K outputs of S - 1 come from new blocks and take the new gain
        tail = sorted(want)[-drop:] if drop else []
        for cycle in tail:
            index = src.frame_base(SWITCH_FRAME - 1) + drop + want[cycle][4]
            assert index >= src.frame_base(SWITCH_FRAME)
            assert src.gain_at(index) == new[3]
        if drop and old[3] != new[3]:
            differs = [c for c in tail if model.align(src.y_i[src.frame_base(SWITCH_FRAME - 1) + drop
                                                               + want[c][4]], old[3])[0] != want[c][0]]
            assert differs, f"stream {s}: old and new gain give the same last outputs of S - 1"

        # Credit counts each notice's own L, and the due count follows the cadence in force
        probe.check_inflight(s)
        due = probe.due[s]
        before = [due[c] for c in range(start - 200, start)]
        after = [due[c] for c in range(start + 4, start + 200)]
        assert set(before) == {due_strobes(*old[:3])}, f"stream {s}: due before S {set(before)}"
        assert set(after) == {due_strobes(*new[:3])}, f"stream {s}: due from S on {set(after)}"
        assert bench.switch_cfg_of(s) == {"rate": new[0], "interp": new[1], "decim": new[2],
                                          "coef_set": s, "phase": 0, "gain": new[3]}
        dut._log.info(f"stream {s}: taken {taken - start} cycles after the first strobe of S,"
                      f" {len(after_pulse)} strobes of S - 1 after its pulse")


@cocotb.test()
async def test_switch_skips(dut):
    """Skips around a switch pay with the L of their own block, old before the flag, new after."""
    rng = random.Random(22)
    period = 1536
    frames = 5
    # Stream 0 starves late in S - 1, stream 1 just after the first strobe of S. Stream 2 starves
    # on the new blocks before S, whose outputs end S - 1, so it skips them before the switch.
    plans = [((0, 3, 2, 0x20000), (0, 5, 4, 0x26000), 2, 200),
             ((1, 1, 1, 0x20000), (0, 3, 2, 0x1A000), 4, 300),
             ((0, 3, 2, 0x20000), (1, 2, 1, 0x22000), 24, 400)]
    bench = AlignBench(dut, 22, period)
    for s, (old, new, drop, ta) in enumerate(plans):
        bench.add_stream(switch_source(rng, s, old, new, drop, ta, period, frames))
    bench.max_cycles = FIRST_PULSE + (frames + 3) * period
    await bench.start()
    bench.watch_shadow = True
    probe = CreditProbe(bench, [0, 1, 2])
    ArmDropper(bench)
    pulses = await start_streams(bench, frames)
    await bench.run_until(pulses[2] + 300)
    for s, (_, new, _, _) in enumerate(plans):
        plan_switch(bench, s, SWITCH_FRAME, new)
    arm_cycle = pulses[2] + 310
    await bench.run_until(arm_cycle)
    for s in range(len(plans)):
        bench.set_arm(s, 1)

    # Hold some blocks of each stream past their strobes
    releases = {}
    start = bench.timing.frame_air(SWITCH_FRAME)
    for s, (offset, count) in enumerate(((-30, 20), (1, 20), (1, 8))):
        src = bench.streams[s]
        flagged = next(n for n, b in enumerate(src.plan()) if b.segment == 1)
        if s == 2:
            releases[s] = start + src.ta + D_ALIGN - 30
        else:
            held = src.plan()[flagged + offset]
            air = bench.timing.frame_air(held.frame) + held.within * held.cadence + src.ta + D_ALIGN
            releases[s] = air + 500
        src.hold_until = {b: releases[s] for b in range(flagged + offset, flagged + offset + count)}
    await bench.run_until(pulses[frames + 1] + period)
    assert not bench.violations, bench.violations[0]

    for s, (old, new, drop, ta) in enumerate(plans):
        src = bench.streams[s]
        guards = bench.check_stream(s, [2, 3, SWITCH_FRAME, SWITCH_FRAME + 1],
                                    frame_span(bench, s, 2)[0],
                                    frame_span(bench, s, SWITCH_FRAME + 1)[1],
                                    exact_after=releases[s] + 400, log=dut._log)
        old_skips = sum(1 for _, segment in src.skips if segment == 0)
        new_skips = sum(1 for _, segment in src.skips if segment == 1)
        assert guards > 0, f"stream {s}: no guard zero"
        # Stream 0 skips old blocks and may go on into new ones, the others only skip new ones
        assert (old_skips > 0) if s == 0 else (old_skips == 0 and new_skips > 0), \
            f"stream {s}: {old_skips} old and {new_skips} new blocks skipped"
        taken = check_switch_taken(bench, s, arm_cycle, new)
        if s == 2:
            early = [c for c, segment in src.skips if segment == 1 and c + GRANT_LATENCY < taken]
            assert early, f"stream {s}: no new block skipped before the switch was taken"
        probe.check_inflight(s)
        dut._log.info(f"stream {s}: {guards} guard zeros, {old_skips} old and {new_skips} new"
                      f" blocks skipped")


@cocotb.test()
async def test_switch_waits_for_flagged_block(dut):
    """A flagged block granted after the first strobe of S delays the switch, not the cadence."""
    rng = random.Random(23)
    period = 1536
    frames = 5
    plans = [((2, 4, 1, 0x20000), (0, 3, 2, 0x18000), 0, 300),
             ((0, 3, 2, 0x20000), (1, 5, 2, 0x28000), 3, 150)]
    bench = AlignBench(dut, 23, period)
    for s, (old, new, drop, ta) in enumerate(plans):
        bench.add_stream(switch_source(rng, s, old, new, drop, ta, period, frames))
    bench.max_cycles = FIRST_PULSE + (frames + 3) * period
    await bench.start()
    bench.watch_shadow = True
    probe = CreditProbe(bench, [0, 1])
    ArmDropper(bench)
    pulses = await start_streams(bench, frames)
    await bench.run_until(pulses[2] + 300)
    flagged = {}
    for s, (_, new, _, _) in enumerate(plans):
        plan_switch(bench, s, SWITCH_FRAME, new)
        src = bench.streams[s]
        flagged[s] = next(n for n, b in enumerate(src.plan()) if b.segment == 1)
        hold = bench.timing.frame_air(SWITCH_FRAME) + src.ta + D_ALIGN + 120 + 40 * s
        src.hold_until = {flagged[s]: hold}
    arm_cycle = pulses[2] + 310
    await bench.run_until(arm_cycle)
    for s in range(len(plans)):
        bench.set_arm(s, 1)
    await bench.run_until(pulses[frames + 1] + period)
    assert not bench.violations, bench.violations[0]

    for s, (old, new, drop, ta) in enumerate(plans):
        src = bench.streams[s]
        start = first_strobe(bench, s, SWITCH_FRAME)
        grant = next(c for c, _, block in src.notices if block == flagged[s])
        assert grant > start + 100, f"stream {s}: flagged block granted on {grant}, S starts {start}"
        guards = bench.check_stream(s, [2, 3, SWITCH_FRAME, SWITCH_FRAME + 1],
                                    frame_span(bench, s, 2)[0],
                                    frame_span(bench, s, SWITCH_FRAME + 1)[1],
                                    exact_after=grant + 400, log=dut._log)
        assert guards > 0
        taken = check_switch_taken(bench, s, arm_cycle, new)
        assert grant < taken <= grant + GRANT_LATENCY + 4, \
            f"stream {s}: flagged block granted on {grant}, switch taken on {taken}"
        # The cadence in force changed at the first strobe of S, before the switch was taken
        due = [probe.due[s][c] for c in range(start + 4, grant)]
        assert set(due) == {due_strobes(*new[:3])}, f"stream {s}: due while waiting {set(due)}"
        probe.check_inflight(s)
        dut._log.info(f"stream {s}: flagged block granted {grant - start} cycles into S,"
                      f" taken {taken - grant} cycles after, {guards} guard zeros")


@cocotb.test()
async def test_switch_cancel(dut):
    """An armed switch is cancelled by a fall of the arm, a stop, a packet reset and a radio reset."""
    rng = random.Random(24)
    period = 1536
    frames = 12
    old = (0, 3, 2, 0x20000)
    new = (1, 3, 1, 0x2C000)
    bench = AlignBench(dut, 24, period)
    for s in range(4):
        bench.add_stream(switch_source(rng, s, old, new, s, 60 * s, period, frames))
    bench.max_cycles = FIRST_PULSE + (frames + 3) * period
    await bench.start()
    bench.watch_shadow = True
    ArmDropper(bench)
    pulses = await start_streams(bench, frames)
    await bench.run_until(pulses[2] + 300)
    values = {"rate": new[0], "interp": new[1], "decim": new[2], "coef_set": 5, "phase": 6,
              "gain": new[3]}
    for s in range(4):
        bench.set_switch(s, SWITCH_FRAME, values)
    arm_cycle = pulses[2] + 310
    await bench.run_until(arm_cycle)
    for s in range(4):
        bench.set_arm(s, 1)
    await bench.run_until(arm_cycle + 10)
    assert bench.read("switch_armed_o") & 0xF == 0xF
    assert all(bench.switch_cfg_of(s) == values for s in range(4))
    shadow_before = [bench.shadow_of(s) for s in range(4)]

    # Stream 0 by a fall of its arm, stream 1 by a stop
    cancel_at = pulses[3] + 200
    await bench.run_until(cancel_at)
    bench.set_arm(0, 0)
    bench.set_run(1, 0)
    await bench.run_until(cancel_at + 6)
    assert bench.read("switch_armed_o") & 0xF == 0xC
    for s in (0, 1):
        falls = [c for c, level in bench.armed_changes[s] if level == 0]
        assert falls and cancel_at < falls[0] <= cancel_at + 4, f"stream {s}: armed fell on {falls}"

    # Streams 2 and 3 see no flagged block, so they stay armed past S until a packet reset
    reset_at = pulses[SWITCH_FRAME + 2] + 500
    await bench.run_until(reset_at - 1)
    assert bench.read("switch_armed_o") & 0xF == 0xC, "switch left without its flagged block"
    bench.pkt_reset_cycles = {reset_at}
    for s in range(4):
        bench.set_run(s, 0)
    await bench.run_until(reset_at + 6)
    assert bench.read("switch_armed_o") == 0
    for s in (2, 3):
        falls = [c for c, level in bench.armed_changes[s] if level == 0]
        assert falls and reset_at < falls[0] <= reset_at + 3, f"stream {s}: armed fell on {falls}"
    for s in range(4):
        assert not bench.events[s][EVENT_SWITCH_TAKEN], f"stream {s}: cancelled switch taken"

    # Stream 0 ran on the old configuration through S
    assert bench.shadow_of(0) == shadow_before[0], "stream 0: shadow changed by a cancelled switch"
    guards = bench.check_stream(0, [2, 3, SWITCH_FRAME, SWITCH_FRAME + 1], frame_span(bench, 0, 2)[0],
                                frame_span(bench, 0, SWITCH_FRAME + 1)[1], exact_after=0,
                                log=dut._log)
    assert guards == 0

    # Streams 1 and 2 restart with their arm still high: no capture without a new rising edge
    restart = SWITCH_FRAME + 5
    for s in (1, 2):
        src = bench.streams[s]
        src.arm = restart
        src.reset()
    bench.write_cfg()
    await bench.run_until(reset_at + 60)
    for s in (1, 2):
        bench.set_run(s, 1)
    await bench.run_until(reset_at + 100)
    assert bench.read("run_ack_o") >> 1 & 0x3 == 0x3
    assert bench.read("switch_armed_o") == 0, "armed again without a new rising edge"

    # A new rising edge on stream 1 arms for frame restart + 2, and that switch is taken
    switch_frame = restart + 2
    plan_switch(bench, 1, switch_frame, new)
    bench.set_arm(1, 0)
    bench.set_arm(2, 0)
    await bench.run_until(reset_at + 110)
    arm_again = bench.cycle
    bench.set_arm(1, 1)
    await bench.run_until(pulses[switch_frame + 2] + 200)
    assert not bench.violations, bench.violations[0]
    taken = check_switch_taken(bench, 1, arm_again, new)
    start = first_strobe(bench, 1, switch_frame)
    assert start <= taken <= start + 3
    bench.check_stream(1, [restart, switch_frame - 1, switch_frame, switch_frame + 1],
                       frame_span(bench, 1, restart)[0], frame_span(bench, 1, switch_frame + 1)[1],
                       exact_after=0, log=dut._log)

    # Radio reset with stream 2 armed: the switch is gone, and a run after it needs a new edge
    bench.set_arm(2, 1)
    await bench.run_until(bench.cycle + 6)
    assert bench.read("switch_armed_o") >> 2 & 1
    dut.rst_ni.value = 0
    await FallingEdge(dut.clk_i)
    assert int(dut.switch_armed_o.value) == 0, "armed state survived the radio reset"
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    for _ in range(20):
        await FallingEdge(dut.clk_i)
        assert int(dut.switch_armed_o.value) == 0
    assert int(dut.run_ack_o.value) >> 2 & 1, "stream 2 did not restart after the reset"
    dut.switch_arm_i.value = 0
    await FallingEdge(dut.clk_i)
    dut.switch_arm_i.value = 1 << 2
    for _ in range(3):
        await FallingEdge(dut.clk_i)
    assert int(dut.switch_armed_o.value) == 1 << 2, "a new rising edge after the reset did not arm"
