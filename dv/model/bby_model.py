# Transaction-level model of the jitter buffer: frames in, timed samples and counters out

from bisect import bisect_right
from dataclasses import dataclass
from fractions import Fraction

import numpy as np

import ecc
from ecpri import RX_ACCEPTED, RX_NOT_ECPRI, parse_frame
from playout import CLASS_DELAY, STOP_TIME, FrameLayout, Message, PendingConfig, StreamConfig, StreamState
from reassembly import ENTRY_DROPPED, ORDER_MARGIN, STOP_MARGIN, Fragment, Reassembler
from resampler import D_ALIGN, OUT_MAX, OUT_MIN, output_offset, outputs_from_flag
from switch import Switch, SwitchHistory, arm_refusals, boundary_dropped, earliest_take, stream_load
from timebase import FRAME_RESET, TimeBase, frame_distance

NUM_STREAMS = 8
NUM_PORTS = 2
TABLE_ENTRIES = 16
NUM_COEF_SETS = 8

# Stream counter numbers beyond the arrival classes
CNT_ZERO_FILLED = 7
CNT_DISCARDED = 8
CNT_LAST_GUARD = 9
CNT_SATURATED = 10
CNT_ALIGN_ERROR = 11

IRQ_REASSEMBLY_DROP = 1 << 9

# ECC_INJECT outcomes
INJECT_DONE = "injected"
INJECT_MISSED = "missed"
INJECT_EITHER = "injected or missed"

# Last guard
GRANT_LATENCY = 16
BUFFER_SAMPLES = 32
FIFO_SAMPLES = 64
RECOVERY_CYCLES = 160


def cut_outputs(cfg, period, gap):
    """Outputs of a frame that are never strobed when the next pulse comes `gap` cycles after its own."""
    n_out = cfg.n_out(period)
    if gap <= 0:
        return n_out
    strobed = (gap - 1) * cfg.L // (cfg.M * cfg.cps) + 1
    return max(0, n_out - strobed)


def exact_reach(cfg):
    """B, the most cut outputs for which an early pulse leaves no last-guard zero on a spare engine."""
    return (BUFFER_SAMPLES - 2 * cfg.L
            - -(-BUFFER_SAMPLES * cfg.L // (cfg.M * cfg.cps)))


def early_recovery_end(cfg, first_strobe, cut):
    """E = S0 + 2 (M + 1) ceil(C / L) + 160, the last cycle that may carry a last-guard zero after an early
    pulse while the FIFO keeps inputs ready."""
    return first_strobe + 2 * (cfg.M + 1) * -(-cut // cfg.L) + RECOVERY_CYCLES


def underrun_recovery_end(cfg, start, end):
    """E = b + ceil((b - a) (M + 1) / (M (cps - 1) - 1)) + 160 for an underrun of the FIFO from a to b."""
    rate = cfg.M * (cfg.cps - 1) - 1
    return end + -(-(end - start) * (cfg.M + 1) // rate) + RECOVERY_CYCLES


def strobes_within(cfg, cycles):
    """Most strobes of the output cadence that fall in any `cycles` consecutive radio cycles."""
    return -(-max(0, cycles) * cfg.L // (cfg.M * cfg.cps))


def underrun_debt_most(cfg, later):
    """Most samples a stream can owe when its FIFO is refilled `later` cycles after a refill that left it
    owing none, with one strobe more for the refill's crossing phase."""
    return strobes_within(cfg, later) + 1


def guard_zeros(cfg, owed, engine_full):
    """Least and most last-guard zeros for `owed` strobes that found the buffer empty.

    With idle engine cycles the debt is paid by dropping computed samples, so the zeros are the debt. A full
    engine pays through whole-block skips, and the skipped outputs beyond the debt go out as zeros too."""
    if owed <= 0:
        return 0, 0
    if not engine_full:
        return owed, owed
    return owed, -(-owed // cfg.L) * cfg.L


@dataclass
class GuardSpan:
    """Strobes from cycle first to cycle last, and `refills` strobes after last, may carry last-guard zeros."""
    cause: str
    first: int
    last: int
    refills: int = 0


@dataclass
class EarlyPulse:
    pulse: int
    first_strobe: int
    cut: int
    exact: bool


@dataclass
class FrameIn:
    port: int
    data: bytes
    bad_fcs: bool
    arrival: int


@dataclass
class Strobe:
    cycle: int
    i: int
    q: int
    # set where an early pulse or an underrun lets the aligner send a last-guard zero instead of the sample
    guard_allowed: bool = False
    span: int = None


def align_vector(y, gain):
    """Gain, one round half to even of v / 2**34, saturation. Returns values and a saturation mask."""
    y = np.asarray(y, dtype=np.int64)
    if np.any(np.abs(y) >= 1 << 44):
        raise OverflowError("resampler sum outside the range the vector path handles")
    v = y * np.int64(gain)
    quotient = v >> 34
    remainder = v & ((1 << 34) - 1)
    half = 1 << 33
    quotient = quotient + ((remainder > half) | ((remainder == half) & (quotient & 1 == 1)))
    saturated = (quotient > OUT_MAX) | (quotient < OUT_MIN)
    return np.clip(quotient, OUT_MIN, OUT_MAX), saturated


class BbyModel:
    def __init__(self, period):
        self.timebase = TimeBase(period)
        self.eaxc = [[(False, 0, 0)] * TABLE_ENTRIES for _ in range(NUM_PORTS)]
        self.coefs = [[] for _ in range(NUM_COEF_SETS)]
        self.configs = {}
        self.enables = {}
        self.stops = {}
        self.frames = []
        self.port_log = [[] for _ in range(NUM_PORTS)]
        self.streams = {}
        self.warnings = []
        self.saturations = {}
        self.saturations_guarded = {}
        self.underruns = {}
        self.guard_spans = {}
        self.early_pulses = {}
        self.injections = []
        self.bound = {}
        self.inject_outcomes = []
        self.switch_arms = {}
        self.radio_resets = []
        self.histories = {}
        self.flag_writes = {}
        self.strobe_cycles = {}
        self.reassembly_writes = []
        self.timeout_writes = []
        self.reassembler = None

    # Setup
    def set_eaxc(self, port, entry, eaxc_id, stream, valid=True):
        self.eaxc[port][entry] = (valid, eaxc_id, stream)

    def set_coefficients(self, coef_set, taps):
        self.coefs[coef_set] = [int(t) for t in taps]

    def enable(self, stream, cfg, time):
        self.configs[stream] = cfg
        self.enables[stream] = time

    def stop(self, stream, time):
        self.stops[stream] = time

    def arm_switch(self, stream, frame, pending: PendingConfig, time):
        """An accepted write of SWITCH with ARM set that completed at radio cycle `time`."""
        self.switch_arms.setdefault(stream, []).append((frame & 0xFFFF, pending, time))

    def radio_reset(self, time):
        """A radio reset from cycle `time`. It cancels every armed switch. The streams' own stop is not modelled
        here, so a test gives the model a stop() where it needs one."""
        self.radio_resets.append(time)

    def flag_written(self, stream, frame, cycle):
        """The sample FIFO word that carries the switch flag of frame `frame` was written at radio cycle
        `cycle` or later."""
        self.flag_writes[(stream, frame & 0xFFFF)] = cycle

    def underrun(self, stream, start, end):
        """The stream's FIFO offers the resampler no input from cycle start to cycle end."""
        self.underruns.setdefault(stream, []).append((start, end))

    def pulse(self, cycle):
        return self.timebase.pulse(cycle)

    def set_reassembly(self, enabled, time):
        """An accepted write of REASSEMBLY.ENABLE that completed at radio cycle `time`. Such a write is
        accepted only while every stream is stopped, so no arrival can fall near it."""
        self.reassembly_writes.append((time, bool(enabled)))

    def set_reassembly_timeout(self, value, time):
        """An accepted write of REASSEMBLY_TIMEOUT that completed at radio cycle `time`."""
        self.timeout_writes.append((time, value))

    def reassembly_at(self, t):
        """The REASSEMBLY bit in force for a frame whose last beat came at cycle t."""
        enabled = False
        for time, value in sorted(self.reassembly_writes):
            if time < t:
                enabled = value
        return enabled

    def add_frame(self, port, data, bad_fcs, arrival):
        self.frames.append(FrameIn(port, bytes(data), bool(bad_fcs), arrival))

    def inject(self, port, after, cell, word, bit_a, bit_b=None):
        """ECC_INJECT armed at radio cycle `after`. It binds to the first frame on the port whose last beat
        comes after that cycle, so the test must keep the port idle across the write."""
        injection = ecc.Injection(port, after, cell, word, bit_a, bit_b)
        self.injections.append(injection)
        return injection

    def _bind_injections(self):
        self.bound = {}
        self.inject_outcomes = []
        taken = set()
        ordered = sorted(self.frames, key=lambda f: (f.arrival, f.port))
        for injection in sorted(self.injections, key=lambda i: i.after):
            frame = next((f for f in ordered if f.port == injection.port and f.arrival > injection.after
                          and id(f) not in taken), None)
            if frame is None:
                self.inject_outcomes.append((injection, None))
                continue
            taken.add(id(frame))
            self.bound[id(frame)] = injection
            parsed = parse_frame(frame.data, frame.bad_fcs, self.eaxc[frame.port], self._packing(),
                                 self.reassembly_at(frame.arrival))
            if parsed.outcome == RX_ACCEPTED:
                cells = ecc.cell_count(len(parsed.body))
                outcome = INJECT_DONE if injection.cell < cells else INJECT_MISSED
            elif parsed.outcome == RX_NOT_ECPRI:
                # the EtherType is known before the first sample byte
                outcome = INJECT_MISSED
            else:
                outcome = INJECT_EITHER
            self.inject_outcomes.append((injection, outcome))

    def _packing(self):
        packing = {s: 0 for s in range(NUM_STREAMS)}
        packing.update({s: cfg.packing for s, cfg in self.configs.items()})
        return packing

    # Hitless switching
    def _resolve_switches(self):
        """Take, cancel and boundary drop of every accepted arm, and a warning for any arm the design should
        have refused."""
        self.histories = {}
        self.switch_warnings = []
        for stream, arms in self.switch_arms.items():
            if stream not in self.configs:
                self.switch_warnings.append(f"stream {stream}: switch armed on a stream never enabled")
                continue
            cfg = self.configs[stream]
            cancels = sorted(t for t in [self.stops.get(stream)] + self.radio_resets
                             if t is not None and t >= self.enables[stream])
            switches = []
            # arms before the latest enable belong to an earlier run of the stream
            for frame, pending, time in sorted((arm for arm in arms if arm[2] >= self.enables[stream]),
                                               key=lambda arm: arm[2]):
                before = switches[-1].after if switches else cfg
                if switches and frame_distance(frame, switches[-1].frame) <= 0:
                    self.switch_warnings.append(f"stream {stream}: switch to frame {frame} does not follow the "
                                                f"one to frame {switches[-1].frame}, left out")
                    continue
                switch = Switch(frame, pending, time, before, pending.applied_to(before))
                pulse = self.timebase.pulse_of(frame, time)
                take = None if pulse is None else earliest_take(pulse + cfg.ta + D_ALIGN,
                                                                self.flag_writes.get((stream, frame)),
                                                                switch.after.M)
                cancel = next((t for t in cancels if t >= time), None)
                if cancel is not None and (take is None or cancel <= take):
                    switch.cancel_time = cancel
                elif take is not None:
                    switch.take_time = take
                    switch.drop_time = self._boundary_drop(frame, take)
                switches.append(switch)
            self.histories[stream] = SwitchHistory(cfg, switches, self.timebase)
        for stream, history in self.histories.items():
            for number, switch in enumerate(history.switches):
                earlier = history.switches[number - 1] if number else None
                # the write is checked a few cycles before it completes, on a lagging view of radio time
                for t in (switch.arm_time - 64, switch.arm_time, switch.arm_time + 64):
                    reasons = self._arm_reasons(stream, switch, earlier, t)
                    if reasons:
                        self.switch_warnings.append(f"stream {stream}: arm of frame {switch.frame} at "
                                                    f"{switch.arm_time} is refused at {t}: {', '.join(reasons)}")
                        break
        return self.histories

    def _boundary_drop(self, boundary, take):
        seen = self.timebase.latest(take)
        if seen is not None and boundary_dropped(boundary, seen[0]):
            return take
        k = bisect_right(self.timebase.pulses, take)
        for cycle, number in zip(self.timebase.pulses[k:], self.timebase.frames[k:]):
            if boundary_dropped(boundary, number):
                return cycle
        return None

    def _running_at(self, stream, t):
        enable = self.enables.get(stream)
        if enable is None or t < enable:
            return False
        stop = self.stops.get(stream)
        if stop is not None and enable <= stop <= t:
            return False
        return not any(enable <= reset <= t for reset in self.radio_resets)

    def _load_of(self, stream, t):
        """(configuration in force, pending values or None) of a stream for a budget check at cycle t."""
        history = self.histories.get(stream)
        if history is None:
            return self.configs[stream], None
        armed = history.armed_at(t)
        return history.config_at(t), None if armed is None else armed.pending

    def _arm_reasons(self, stream, switch, earlier, t):
        # Only the view of radio time lags the write; the register state is the one at its completion
        cfg = self.configs[stream]
        done = switch.arm_time
        seen = self.timebase.latest(t)
        frame_now, epoch = (FRAME_RESET, None) if seen is None else seen
        started = any(self.enables[stream] < cycle <= t and number == cfg.arm
                      for cycle, number in zip(self.timebase.pulses, self.timebase.frames))
        others = [self._load_of(s, done) for s in self.configs if s != stream and self._running_at(s, done)]
        armed = earlier is not None and earlier.armed_at(done)
        return arm_refusals(switch.before, switch.pending, [len(taps) for taps in self.coefs], self.timebase.period,
                            frame_now, switch.frame, started, epoch, t, others, armed, self._running_at(stream, done))

    def _history(self, stream):
        if stream not in self.histories and stream in self.switch_arms:
            self._resolve_switches()
        return self.histories.get(stream)

    def _layout(self, stream):
        cfg = self.configs[stream]
        history = self._history(stream)
        switches = [] if history is None else [(frame_distance(sw.frame, cfg.arm), sw.after)
                                                for sw in history.switches]
        return FrameLayout(cfg, self.timebase.period, switches)

    def switch_taken(self, stream):
        """Radio cycles at which the stream's switches were taken. The registers follow within 64 cycles."""
        history = self._resolve_switches().get(stream)
        return [] if history is None else [sw.take_time for sw in history.switches if sw.take_time is not None]

    def switch_take_windows(self, stream):
        """(earliest, latest) radio cycle of the take of each taken switch of the stream, after outputs().

        The latest is the first strobe of frame S, or where an underrun's guard span holds that strobe, the
        first strobe after the span. That strobe carries its own output, so the flagged block has landed."""
        history = self._resolve_switches().get(stream)
        if history is None:
            return []
        if stream not in self.strobe_cycles:
            raise RuntimeError(f"stream {stream}: take windows asked for before the outputs")
        cycles = [c for c in self.strobe_cycles[stream] if c is not None]
        windows = []
        for sw in history.switches:
            if sw.take_time is None:
                continue
            first_strobe = self.timebase.pulse_of(sw.frame, sw.arm_time) + history.cfg.ta + D_ALIGN
            latest = first_strobe
            for span in self.guard_spans.get(stream, []):
                end = self._span_end(span, cycles)
                if span.cause == "underrun" and span.first <= first_strobe <= end:
                    latest = max(latest, next((c for c in cycles if c > end), float("inf")))
            windows.append((sw.take_time, latest))
        return windows

    def switch_cancelled(self, stream):
        """Radio cycles of the stops and radio resets that cancelled an armed switch of the stream."""
        history = self._resolve_switches().get(stream)
        return [] if history is None else [sw.cancel_time for sw in history.switches if sw.cancel_time is not None]

    def config_at(self, stream, t):
        """CFG and GAIN of a stream at cycle t, as a StreamConfig."""
        history = self._resolve_switches().get(stream)
        return self.configs[stream] if history is None else history.config_at(t)

    def frame_config(self, stream, rel):
        """Configuration that frame arm + rel of a stream plays with."""
        return self._layout(stream).config(rel)

    def frame_outputs(self, stream, frames):
        """N_out of each of the first `frames` frames from the arm frame on."""
        layout = self._layout(stream)
        return [layout.config(rel).n_out(self.timebase.period) for rel in range(frames)]

    # Run
    def run(self, until):
        """Plays every frame in. Playout is run twice, deciding each position at its gate and as late as the
        design may, and any arrival whose class differs between the two is reported in warnings."""
        self.until = until
        self._bind_injections()
        self._resolve_switches()
        self.warnings += self.switch_warnings
        self.streams = self._play(until, lagging=False)
        late = self._play(until, lagging=True)
        self.lagging_streams = late
        for s, state in self.streams.items():
            self.warnings += [f"stream {s}: {w}" for w in state.warnings]
            early_classes = [(a, k, m.seq) for a, k, m in state.classes]
            late_classes = [(a, k, m.seq) for a, k, m in late[s].classes]
            for first, second in zip(early_classes, late_classes):
                if first != second:
                    self.warnings.append(f"stream {s}: seq {first[2]} at {first[0]} is class {first[1]} or "
                                         f"{second[1]} depending on how far playout has got")
        return self

    def _play(self, until, lagging):
        streams = {s: StreamState(cfg, self.timebase, self.enables[s], lagging, self.histories.get(s))
                   for s, cfg in self.configs.items()}
        # streams never configured keep the reset CFG, whose packing is 16-bit
        packing = {s: 0 for s in range(NUM_STREAMS)}
        packing.update({s: cfg.packing for s, cfg in self.configs.items()})
        port_log = [[] for _ in range(NUM_PORTS)]
        self.unconfigured = [0] * NUM_STREAMS
        reassembler = Reassembler(self.timeout_writes)
        stops = sorted((t, s) for s, t in self.stops.items())
        ordered = sorted(self.frames, key=lambda f: (f.arrival, f.port))
        parsed_all = [parse_frame(f.data, f.bad_fcs, self.eaxc[f.port], packing, self.reassembly_at(f.arrival))
                      for f in ordered]
        accepted = [k for k, parsed in enumerate(parsed_all) if parsed.outcome == RX_ACCEPTED]
        following = dict(zip(accepted, accepted[1:]))
        for number, (frame, parsed) in enumerate(zip(ordered, parsed_all)):
            while stops and stops[0][0] <= frame.arrival:
                t, s = stops.pop(0)
                streams[s].stop(t)
                reassembler.stop(s, t, t + STOP_TIME)
            port_log[frame.port].append((frame.arrival, parsed.outcome, parsed))
            if parsed.outcome != RX_ACCEPTED:
                continue
            if not lagging:
                self._stop_warning(frame, parsed)
                if number in following:
                    self._order_warning(reassembler, (frame, parsed),
                                        (ordered[following[number]], parsed_all[following[number]]))
            joined = self._feed(reassembler, frame, parsed)
            if parsed.fragment:
                if joined is not None:
                    streams[joined.stream].arrive(Message(joined.stream, joined.seq, joined.frame, joined.index,
                                                          joined.count, joined.samples, joined.arrival,
                                                          joined.port, ecc=joined.ecc))
                continue
            state = streams.get(parsed.stream)
            if state is None:
                self.unconfigured[parsed.stream] += 1
                continue
            samples, read = parsed.samples, None
            injection = self.bound.get(id(frame))
            if injection is not None:
                read = ecc.read_message(parsed.packing, parsed.count, parsed.body, injection)
                samples = read.samples
            state.arrive(Message(parsed.stream, parsed.seq, parsed.frame, parsed.index, parsed.count,
                                 samples, frame.arrival, frame.port, ecc=read))
        for t, s in stops:
            streams[s].stop(t)
            reassembler.stop(s, t, t + STOP_TIME)
        reassembler.expire(until)
        for state in streams.values():
            state.advance(until)
        if not lagging:
            self.reassembler = reassembler
            self.warnings += reassembler.warnings
        if not lagging:
            self.port_log = port_log
        return streams

    def _feed(self, reassembler, frame, parsed):
        """Hands one accepted arrival to the reassembly table. Returns the message it completes, if any."""
        running = self._running_at(parsed.stream, frame.arrival)
        if not parsed.fragment:
            reassembler.seen(parsed.stream, parsed.seq, frame.arrival, running)
            return None
        return reassembler.take(Fragment(parsed.stream, parsed.seq, parsed.subseq, parsed.last, parsed.body,
                                         frame.arrival, frame.port, parsed.frame, parsed.index, parsed.count,
                                         parsed.packing, self.bound.get(id(frame))), running)

    def _stop_warning(self, frame, parsed):
        stop = self.stops.get(parsed.stream)
        if parsed.fragment and stop is not None and 0 <= stop - frame.arrival <= STOP_MARGIN:
            self.warnings.append(f"stream {parsed.stream} seq {parsed.seq} subsequence {parsed.subseq} at "
                                 f"{frame.arrival}: a fragment this close before the stop may be dropped")

    def _order_warning(self, reassembler, first, second):
        """Two arrivals of one stream that end on different ports within 4 packet cycles may be taken in either
        order. Both orders are tried on copies of the table, and a warning is given where they differ."""
        (frame_a, parsed_a), (frame_b, parsed_b) = first, second
        if (frame_a.port == frame_b.port or frame_b.arrival - frame_a.arrival > ORDER_MARGIN
                or parsed_a.stream != parsed_b.stream or not (parsed_a.fragment or parsed_b.fragment)):
            return
        results = []
        for pair in ((first, second), (second, first)):
            copy = reassembler.fork()
            joined = [self._feed(copy, frame, parsed) for frame, parsed in pair]
            events = sorted((e.kind, e.reason, e.seq, e.fragments) for e in copy.events)
            results.append((events, sorted(j.seq for j in joined if j is not None)))
        if results[0] != results[1]:
            self.warnings.append(f"stream {parsed_a.stream}: seq {parsed_a.seq} on port {frame_a.port} and seq "
                                 f"{parsed_b.seq} on port {frame_b.port} end {frame_b.arrival - frame_a.arrival} "
                                 f"cycles apart, and the two orders the design may take them in differ")

    # Radio side
    def outputs(self, stream, frames):
        """Expected strobes of stream for `frames` frames from its arm frame on."""
        cfg = self.configs[stream]
        state = self.streams[stream]
        layout = state.layout
        period = self.timebase.period
        total = layout.output_start(frames) + cfg.K
        x_i, x_q = state.input_samples(layout.last_input(total))

        # z is y1, then y2 and so on, each aligned with the gain of its own blocks
        parts = []
        for flag, _, count, segment in layout.segments(total):
            taps = self.coefs[segment.coef_set]
            y_i = outputs_from_flag(taps, x_i, segment.L, segment.M, flag, count, segment.phase)
            y_q = outputs_from_flag(taps, x_q, segment.L, segment.M, flag, count, segment.phase)
            parts.append(align_vector(y_i, segment.gain) + align_vector(y_q, segment.gain))
        out_i, sat_i, out_q, sat_q = (np.concatenate([part[n] for part in parts])[cfg.K:] for n in range(4))

        strobes = []
        saturated = []
        offsets = {}
        pulse = self.timebase.pulse_of(cfg.arm, self.enables[stream])
        for rel in range(frames):
            frame_cfg = layout.config(rel)
            n_out = frame_cfg.n_out(period)
            shape = (frame_cfg.L, frame_cfg.M, frame_cfg.cps)
            if shape not in offsets:
                offsets[shape] = [output_offset(k, *shape) for k in range(n_out)]
            frame_pulse = None if pulse is None else self._pulse_after(pulse, rel)
            next_pulse = None if frame_pulse is None else self._pulse_after(pulse, rel + 1)
            # an early pulse ends the frame at the next frame's first strobe
            cut = None
            if next_pulse is not None and cut_outputs(frame_cfg, period, next_pulse - frame_pulse):
                cut = next_pulse + cfg.ta + D_ALIGN
            first = layout.output_start(rel)
            for k in range(n_out):
                j = first + k
                cycle = None if frame_pulse is None else frame_pulse + cfg.ta + D_ALIGN + offsets[shape][k]
                if cut is not None and cycle >= cut:
                    break
                strobes.append(Strobe(cycle, int(out_i[j]), int(out_q[j])))
                saturated.append(bool(sat_i[j] or sat_q[j]))
        self._mark_guard(stream, layout, pulse, frames, strobes)
        self.saturations[stream] = [strobe.cycle for strobe, flag in zip(strobes, saturated) if flag]
        # a last-guard zero sent in place of one of these is not counted as saturated
        self.saturations_guarded[stream] = [strobe.cycle for strobe, flag in zip(strobes, saturated)
                                            if flag and strobe.guard_allowed]
        return strobes

    def _mark_guard(self, stream, layout, arm_pulse, frames, strobes):
        """Sets guard_allowed on the strobes that may carry last-guard zeros, span by span in time order.
        An early pulse whose cut frame already allows a zero is never taken as the exact case.

        Around a switch each bound is taken with whichever configuration gives the later end, and an early pulse
        between two frames of different configurations is never the exact case."""
        cfg = self.configs[stream]
        period = self.timebase.period
        spans = [GuardSpan("underrun", start, self._underrun_end(layout, cfg, arm_pulse, start, end), 1)
                 for start, end in self.underruns.get(stream, [])]
        early = []
        cycles = [strobe.cycle for strobe in strobes]
        for rel in range(1, frames):
            if arm_pulse is None:
                break
            this = self._pulse_after(arm_pulse, rel)
            before = self._pulse_after(arm_pulse, rel - 1)
            if this is None:
                break
            cut_cfg, new_cfg = layout.config(rel - 1), layout.config(rel)
            cut = cut_outputs(cut_cfg, period, this - before)
            if cut == 0:
                continue
            first_strobe = this + cfg.ta + D_ALIGN
            cut_start = before + cfg.ta + D_ALIGN
            after = self._pulse_after(arm_pulse, rel + 1)
            zero_in_cut = any(span.first <= first_strobe and self._span_end(span, cycles) >= cut_start
                              for span in spans)
            exact = (cut_cfg.pending() == new_cfg.pending() and 1 <= cut <= exact_reach(new_cfg)
                     and not zero_in_cut and self._load_below_clock(this)
                     and (after is None or after > first_strobe))
            early.append(EarlyPulse(this, first_strobe, cut, exact))
            if exact:
                continue
            if cut * cut_cfg.M <= FIFO_SAMPLES * cut_cfg.L:
                end = max(early_recovery_end(c, first_strobe, cut) for c in (cut_cfg, new_cfg))
                spans.append(GuardSpan("early pulse", first_strobe, end, 1))
            else:
                # too far to take the dropped inputs from the FIFO, so the bound does not hold and zeros are
                # allowed up to the next frame's first strobe
                until = after + cfg.ta + D_ALIGN - 1 if after is not None else float("inf")
                spans.append(GuardSpan("early pulse", first_strobe, until, 0))
        for number, span in enumerate(spans):
            for k in self._span_strobes(span, cycles):
                if not strobes[k].guard_allowed:
                    strobes[k].guard_allowed = True
                    strobes[k].span = number
        self.guard_spans[stream] = spans
        self.early_pulses[stream] = early
        self.strobe_cycles[stream] = cycles

    def _underrun_end(self, layout, cfg, arm_pulse, start, end):
        """E of an underrun from cycle start to cycle end, with the configuration of every frame whose strobes
        fall between start and E, whichever gives the latest."""
        configs = self._frame_configs_between(layout, cfg, arm_pulse, start, end)
        while True:
            last = max(underrun_recovery_end(c, start, end) for c in configs)
            more = [c for c in self._frame_configs_between(layout, cfg, arm_pulse, start, last) if c not in configs]
            if not more:
                return last
            configs += more

    def _frame_configs_between(self, layout, cfg, arm_pulse, first, last):
        found = []
        if arm_pulse is not None:
            rel = 0
            while True:
                this = self._pulse_after(arm_pulse, rel)
                if this is None or this + cfg.ta + D_ALIGN > last:
                    break
                after = self._pulse_after(arm_pulse, rel + 1)
                if after is None or after + cfg.ta + D_ALIGN > first:
                    frame_cfg = layout.config(rel)
                    if frame_cfg not in found:
                        found.append(frame_cfg)
                rel += 1
        return found or [layout.config(0)]

    @staticmethod
    def _span_strobes(span, cycles):
        inside = [k for k, cycle in enumerate(cycles) if cycle is not None and span.first <= cycle <= span.last]
        following = [k for k, cycle in enumerate(cycles) if cycle is not None and cycle > span.last]
        return inside + following[:span.refills]

    def _span_end(self, span, cycles):
        chosen = self._span_strobes(span, cycles)
        return max((cycles[k] for k in chosen), default=span.last)

    def _load_below_clock(self, cycle):
        running = [self._load_of(s, cycle) for s, cfg in self.configs.items()
                   if self.enables[s] <= cycle and (self.stops.get(s) is None or self.stops[s] > cycle)]
        return sum((stream_load(cfg, pending) for cfg, pending in running), Fraction(0)) < 1

    def guard_most(self, stream, strobes, first=None, last=None):
        """Most last-guard zeros the stream may send on strobes from cycle first to cycle last."""
        return sum(1 for strobe in strobes if strobe.guard_allowed and strobe.cycle is not None
                   and (first is None or strobe.cycle >= first) and (last is None or strobe.cycle <= last))

    def align_errors(self, stream, t=None):
        """Radio cycles of the pulses that came early or late for a running stream, up to cycle t."""
        t = self.until if t is None else t
        cfg = self.configs[stream]
        arm_pulse = self.timebase.pulse_of(cfg.arm, self.enables[stream])
        if arm_pulse is None:
            return []
        stop = self.stops.get(stream)
        pulses = self.timebase.pulses
        layout = self._layout(stream)
        arm_index = pulses.index(arm_pulse)
        errors = []
        for k in range(arm_index + 1, len(pulses)):
            cycle = pulses[k]
            if cycle > t or (stop is not None and cycle > stop):
                break
            # a pulse so little early that the frame had all its strobes is not early
            gap = cycle - pulses[k - 1]
            cut_cfg = layout.config(k - 1 - arm_index)
            if gap > self.timebase.period or cut_outputs(cut_cfg, self.timebase.period, gap):
                errors.append(cycle)
        return errors

    def _pulse_after(self, arm_pulse, rel):
        k = self.timebase.pulses.index(arm_pulse) + rel
        if k < len(self.timebase.pulses):
            return self.timebase.pulses[k]
        return None

    # Counters
    def port_counters(self, port, t=None):
        counts = [0] * 8
        for arrival, outcome, _ in self.port_log[port]:
            if t is None or arrival <= t:
                counts[outcome] += 1
        return counts

    def stream_counters(self, stream, t=None, latest=False):
        """Counters 0 to 11 of a stream at radio cycle t.

        Events are taken at the earliest time the design may count them, or with latest, at the latest.
        """
        t = self.until if t is None else t
        state = self.streams[stream]
        counts = [0] * 12
        for arrival, klass, _ in state.classes:
            if arrival + (CLASS_DELAY if latest else 0) <= t:
                counts[klass] += 1
        stop = state.stop_time
        counts[CNT_ZERO_FILLED] = state.zero_count(t if stop is None else min(t, stop), latest)
        counts[CNT_DISCARDED] = sum(1 for window in state.discard_times if window[int(latest)] <= t)
        saturations = self.saturations.get(stream, [])
        counts[CNT_SATURATED] = sum(1 for cycle in saturations if cycle is not None and cycle <= t)
        return counts

    def stream_counter_bounds(self, stream, t=None):
        """Least and most that counters 0 to 11 of a stream may read at cycle t, over both playout extremes."""
        t = self.until if t is None else t
        every = [self._run_counters(stream, state, t, lagging, latest)
                 for state, lagging in ((self.streams[stream], False), (self.lagging_streams[stream], True))
                 for latest in (False, True)]
        return [min(column) for column in zip(*every)], [max(column) for column in zip(*every)]

    def _run_counters(self, stream, state, t, lagging, latest):
        """Counters of one playout run at cycle t, each event taken at its earliest or its latest count time.
        The lagging run's decisions already sit at their latest time."""
        counts = [0] * 12
        for arrival, klass, _ in state.classes:
            if arrival + (CLASS_DELAY if latest else 0) <= t:
                counts[klass] += 1
        stop = state.stop_time
        counts[CNT_ZERO_FILLED] = state.zero_count(t if stop is None else min(t, stop), latest or lagging)
        counts[CNT_DISCARDED] = sum(1 for window in state.discard_times if window[int(latest or lagging)] <= t)
        saturations = self.saturations.get(stream, [])
        counts[CNT_SATURATED] = sum(1 for cycle in saturations if cycle is not None and cycle <= t)
        return counts

    def classes(self, stream):
        return [(arrival, klass, message.seq) for arrival, klass, message in self.streams[stream].classes]

    # Reassembly
    def reassembly_counters(self, stream, t=None, latest=False):
        """REASSEMBLED, FRAGMENTS_DROPPED and ENTRIES_DROPPED (counters 13 to 15) of a stream at radio cycle t.

        Each event is taken at the earliest time the design may count it, or with latest, at the latest."""
        t = self.until if t is None else t
        return self.reassembler.counters(stream, t, latest, CLASS_DELAY if latest else 0)

    def reassembly_events(self, stream=None):
        """Every reassembly counter event (reassembly.ReasmEvent), of one stream or of all."""
        return [e for e in self.reassembler.events if stream is None or e.stream == stream]

    def reassembled(self, stream=None):
        """Messages the table completed (reassembly.Joined), in the order they left it."""
        return [j for j in self.reassembler.joined if stream is None or j.stream == stream]

    def reassembly_irq(self, t=None):
        """IRQ_STATUS.REASSEMBLY_DROP as (certainly set by cycle t, may be set by cycle t), as bit masks."""
        t = self.until if t is None else t
        drops = [e for e in self.reassembler.events if e.kind == ENTRY_DROPPED]
        certain = any(e.latest + CLASS_DELAY <= t for e in drops)
        possible = any(e.earliest <= t for e in drops)
        return (IRQ_REASSEMBLY_DROP if certain else 0), (IRQ_REASSEMBLY_DROP if possible else 0)

    # Payload protection
    def _ecc_reads(self, t):
        """(first read, last read, message, certain) of every released message that an injection hit."""
        reads = []
        for state in self.streams.values():
            certain, possible = state.ecc_reads(t)
            reads += [(first, last, m, True) for first, last, m in certain if m.ecc is not None]
            reads += [(first, last, m, False) for first, last, m in possible if m.ecc is not None]
        return sorted(reads, key=lambda r: (r[0], r[1]))

    def ecc_zeroed_bounds(self, stream, t=None):
        """Least and most ECC_ZEROED of a stream may read at cycle t.

        Zeroed samples are counted as they enter the FIFO, four positions at a time from sample 0 of the arm
        frame, so one whose group of four runs past its message waits for the next run, or for ever if the
        stream stops first."""
        t = self.until if t is None else t
        state = self.streams[stream]
        certain, possible = state.ecc_reads(t)
        low = high = 0
        for _, _, message in certain:
            if message.ecc is None:
                continue
            for k in message.ecc.zeroed_at:
                group_end = (message.position + k) | 3
                high += 1
                if group_end < message.position + message.count:
                    low += 1
                else:
                    need = state.need(group_end)
                    low += need <= t and (state.stop_time is None or need <= state.stop_time)
        high += sum(m.ecc.zeroed for _, _, m in possible if m.ecc is not None)
        return low, high

    def ecc_count_bounds(self, t=None):
        """Least and most CORRECTED and UNCORRECTABLE may read at cycle t, as ((low, high), (low, high))."""
        t = self.until if t is None else t
        bounds = []
        for kind in ("corrected", "uncorrectable"):
            low = high = 0
            for _, _, message, certain in self._ecc_reads(t):
                count = getattr(message.ecc, kind)
                high += count
                low += count if certain else 0
            bounds.append((low, high))
        return tuple(bounds)

    def ecc_irq(self, t=None):
        """IRQ_STATUS bits 6 and 7 that are certainly set by cycle t, and those that may be."""
        (corrected_low, corrected_high), (bad_low, bad_high) = self.ecc_count_bounds(t)
        certain = (1 << 7 if corrected_low else 0) | (1 << 6 if bad_low else 0)
        possible = (1 << 7 if corrected_high else 0) | (1 << 6 if bad_high else 0)
        return certain, possible

    def ecc_log(self, since=None, t=None):
        """ECC_LOG values it may read at cycle t after a clear at cycle since, with the cell fields (bits 23:11)
        left zero, because the cell a message gets is not seen at the ports."""
        t = self.until if t is None else t
        candidates = []
        for first, last, message, certain in self._ecc_reads(t):
            bad = [e for e in message.ecc.events if e.outcome == ecc.UNCORRECTABLE]
            if not bad:
                continue
            if since is not None and last < since:
                continue
            event = min(bad, key=lambda e: (e.cell, e.word))
            whole = certain and (since is None or first >= since)
            candidates.append((first, last, message.stream, ecc.log_word(0, event.word, event.syndrome), whole))
        # unpack reads the messages of one stream in order, so only other streams can overtake the first
        allowed = set()
        settled = None
        for first, last, stream, value, whole in candidates:
            if settled is not None and (first > settled[0] or stream == settled[1]):
                continue
            allowed.add(value)
            if whole and settled is None:
                settled = (last, stream)
        if settled is None:
            allowed.add(0)
        return allowed


__all__ = ["BbyModel", "PendingConfig", "StreamConfig", "Strobe", "FrameIn", "frame_distance"]
