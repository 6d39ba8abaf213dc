import random
import sys
from dataclasses import dataclass

# Heavy imports with cocotb's assertion rewriting off, as in test_top.
_rewriters = [hook for hook in sys.meta_path if type(hook).__name__ == "AssertionRewritingHook"]
for _hook in _rewriters:
    sys.meta_path.remove(_hook)
import scapy.all  # noqa: E402, F401
import scipy.signal  # noqa: E402, F401
sys.meta_path[:0] = _rewriters

import cocotb  # noqa: E402

import regs  # noqa: E402
from bby_model import CNT_ALIGN_ERROR, CNT_LAST_GUARD, CNT_SATURATED, CNT_ZERO_FILLED  # noqa: E402
from ecpri import PACK_16, PACK_BFP9, PACK_BFP12  # noqa: E402
from playout import CLASS_LATE, CLASS_MISPLACED, GATE_GUARD, PendingConfig, StreamConfig  # noqa: E402
from resampler import D_ALIGN, block_load, design_taps  # noqa: E402
from stimulus import (StreamPlan, build_switch_messages, check_port_counters, check_strobes,  # noqa: E402
                      counter_faults, frame_configs, matched_taps, output_delay, packet_of, program_stream,
                      read_stream_counters, switch_schedule)
from switch import budget_ok  # noqa: E402
from test_alignment import (DRY_LIMIT, REFILL, flag_write, guard_counter_faults, run_dry,  # noqa: E402
                            saturation_faults, span_faults)
from test_scenarios import irq_faults  # noqa: E402
from test_top import bring_up, log_model, report  # noqa: E402

P = 1344
LATE = 2560
EARLY = 4608
# Queueing at the ports only delays a message, by up to about 300 cycles with four streams on a port, so
# the leads sit nearer the early limit.
LEAD = 3800
JITTER = 500
# a fixed lead this far inside a limit
EDGE = 200
TIMEOUT_US = 1000
FRAMES_AHEAD = 40
# The packet side sees a pulse 1 to 8 radio cycles after it.
SYNC_LAG = 8
ARM_MARGIN = 64
TAKE_SLACK = 64
# Registers are watched from this many cycles before the first strobe of frame S.
WATCH_BEFORE = 160
# Cycles from the take to the completion of an arm made as soon as SWITCH_DONE reads 1: the take slack, one
# read pair of the watch, two pending writes and two arm writes.
REARM_SPAN = TAKE_SLACK + 100
# Each stream takes eight writes to program, at most this many radio cycles each.
WRITE_CYCLES = 12
AMPLITUDE = 6000


@dataclass
class TakeRead:
    begin: int
    end: int
    status: int
    switch: int
    irq: int


@dataclass
class Take:
    stream: int
    frame: int
    reads: list
    # first strobe of frame S by the pulses driven, the earliest the switch can be taken
    first_strobe: int


class Bench:
    """Streams, pulses, switches and the register watch of one test."""

    def __init__(self, env, first, faults, seed):
        self.env = env
        self.first = first
        self.faults = faults
        self.rng = random.Random(seed)
        self.epochs = {f: first + f * P for f in range(FRAMES_AHEAD)}
        self.plans = []
        self.arm_frame = None
        self.planned = {}
        self.current = {}
        self.messages = {}
        self.configs = {}
        self.takes = []
        self.probes = []
        self.rearm_spans = {}
        # (stream, frame S, radio cycle) of each flagged word written into a sample FIFO after a hold
        self.flag_writes = []

    # Pulses
    async def early_pulse(self, frame, cycles):
        """Frame `frame` starts `cycles` early and the period runs on from its pulse."""
        env = self.env
        # the pulse generator is replaced between pulses, never while one is high
        while any(-SYNC_LAG <= epoch - env.radio_cycle() <= SYNC_LAG for epoch in self.epochs.values()):
            await env.clocks(8, radio=True)
        for f in range(frame, FRAMES_AHEAD):
            self.epochs[f] -= cycles
        now = env.radio_cycle()
        env.timing.schedule([epoch for epoch in self.epochs.values() if epoch > now], then_every=P)

    def frame_now(self, cycle):
        """FRAME_NOW as the packet side has it at `cycle`, or None while a pulse may still be crossing."""
        now = max(f for f, epoch in self.epochs.items() if epoch <= cycle)
        return None if cycle - self.epochs[now] <= SYNC_LAG else now

    def window_opens(self, frame, cfg, now):
        return self.epochs[now] + (frame - now) * P + cfg.ta - cfg.early

    def earliest_switch(self, cfg, begin, end, after=None, strict=False):
        """Earliest frame S that the arm checks accept for an arm checked anywhere from cycle begin to cycle end.

        Returns None when a pulse comes within the write's reach, and with strict also when the window of an
        earlier frame opens there, so that an arm for S - 1 could go either way. `after` is an arm frame that
        has not started yet."""
        now = self.frame_now(begin)
        if now is None or self.frame_now(end) != now:
            return None
        frame = now + 2 if after is None else max(now + 2, after + 1)
        while self.window_opens(frame, cfg, now) <= end + ARM_MARGIN:
            if strict and self.window_opens(frame, cfg, now) >= begin - ARM_MARGIN:
                return None
            frame += 1
        return frame

    def first_strobe(self, stream, frame):
        return self.epochs[frame] + self.current[stream].ta + D_ALIGN

    # Setup
    async def program(self, plans, coefs):
        """Writes the sets and enables the streams on the first arm frame whose messages all go out after the
        enables."""
        env = self.env
        for coef_set, taps in coefs.items():
            await env.set_coefficients(coef_set, taps)
        await env.write(regs.IRQ_ENABLE, regs.IRQ_SWITCH_DONE)
        ready = env.radio_cycle() + 8 * WRITE_CYCLES * len(plans) + 100
        least_ta = min(p.cfg.ta for p in plans)
        arm = next(f for f in range(FRAMES_AHEAD) if self.epochs[f] + least_ta - EARLY > ready)
        for plan in plans:
            plan.cfg.arm = arm
            await program_stream(env, plan)
            self.current[plan.stream] = plan.cfg
        if env.radio_cycle() > ready:
            self.faults.append(f"setup: programming ended at cycle {env.radio_cycle()}, planned by {ready}")
        self.plans = plans
        self.arm_frame = arm
        return arm

    async def arm_now(self, stream, pending, later=1, frame=None):
        """Arms a switch to `pending` for the earliest frame the checks allow plus `later` frames, or for
        `frame` if it is given and allowed."""
        env = self.env
        cfg = self.current[stream]
        # the model checks an arm over the 64 cycles before it completes, which must not reach the enable
        await env.wait_radio(max(when for _, when in env.streams.values()) + 2 * ARM_MARGIN)
        earliest = None
        while earliest is None:
            begin = env.radio_cycle()
            earliest = self.earliest_switch(cfg, begin, begin + 4 * WRITE_CYCLES, after=self.arm_frame)
            if earliest is None:
                await env.wait_radio(begin + 2 * ARM_MARGIN)
        if frame is None:
            frame = earliest + later
        elif frame < earliest:
            raise AssertionError(f"setup: stream {stream} cannot be armed for frame {frame} at cycle {begin}")
        await env.set_pending(stream, pending)
        await env.arm_switch(stream, frame)
        if env.radio_cycle() > begin + 4 * WRITE_CYCLES:
            self.faults.append(f"setup: arm of stream {stream} took until cycle {env.radio_cycle()}")
        self.planned.setdefault(stream, {})[frame] = pending
        return frame

    def plan_rearm(self, stream, frame, pending, span=REARM_SPAN, strict=False):
        """Frame S of a switch to `pending` that is armed within `span` cycles after the switch at `frame` is
        taken, the earliest that the checks then allow."""
        take = self.first_strobe(stream, frame)
        second = self.earliest_switch(self.current[stream], take, take + span, strict=strict)
        if second is None:
            raise AssertionError(f"setup: a second arm from cycle {take} lies too close to a pulse or a window")
        self.planned.setdefault(stream, {})[second] = pending
        self.rearm_spans[(stream, second)] = (take, take + span)
        return second

    async def rearm(self, stream, frame, refused_first=False):
        """Arms the planned switch at `frame`, after a refused arm for the frame before it with refused_first."""
        env = self.env
        await env.set_pending(stream, self.planned[stream][frame])
        if refused_first:
            await env.arm_switch(stream, frame - 1, refused=True)
        await env.arm_switch(stream, frame)
        begin, end = self.rearm_spans[(stream, frame)]
        if env.radio_cycle() > end:
            self.faults.append(f"setup: stream {stream} armed frame {frame} at cycle {env.radio_cycle()}, "
                               f"planned from {begin} to {end}")

    def traffic(self, last_frame, leads=None, skip=()):
        """Messages of every stream from the arm frame to `last_frame`, each frame at its own rate, with leads
        and losses given by (stream, frame, index)."""
        sends = []
        for plan in self.plans:
            s = plan.stream
            configs = frame_configs(plan.cfg, self.planned.get(s, {}), range(self.arm_frame, last_frame + 1))
            messages = build_switch_messages(plan, configs, self.rng, P)
            by_key = {(s, m.frame, m.index): m.seq for m in messages}
            fixed = {by_key[key]: lead for key, lead in (leads or {}).items() if key[0] == s}
            lost = {by_key[key] for key in skip if key[0] == s}
            sends += switch_schedule(plan, messages, configs, self.epochs, self.rng, LEAD, JITTER, fixed, lost)
            self.messages[s] = messages
            self.configs[s] = configs
        if min(send[0] for send in sends) <= self.env.radio_cycle():
            self.faults.append("setup: a message is due before the traffic starts")
        cocotb.start_soon(self.env.send_at(sends))
        self.last_frame = last_frame

    def message(self, stream, frame, index):
        return next(m for m in self.messages[stream] if m.frame == frame and m.index == index)

    # Register watch
    async def watch_take(self, stream, frame, stop_at_done=False, limit=3000):
        """Reads STATUS and SWITCH from before the first strobe of frame S until SWITCH_DONE has read 1 for a
        while, or with stop_at_done, until it first reads 1."""
        env = self.env
        first_strobe = self.first_strobe(stream, frame)
        await env.wait_radio(first_strobe - WATCH_BEFORE - 40)
        cfg = self.current[stream]
        word = await env.read(regs.stream_reg(stream, regs.CFG))
        gain = await env.read(regs.stream_reg(stream, regs.GAIN))
        if (word, gain) != (cfg.cfg_word(), cfg.gain):
            self.faults.append(f"stream {stream}: CFG {word:#x} and GAIN {gain:#x} before the switch at frame "
                               f"{frame}, expected {cfg.cfg_word():#x} and {cfg.gain:#x}")
        await env.wait_radio(first_strobe - WATCH_BEFORE)
        reads = []
        done = None
        while env.radio_cycle() < first_strobe + limit:
            begin = env.radio_cycle()
            status = await env.stream_status(stream)
            switch = await env.read(regs.stream_reg(stream, regs.SWITCH))
            reads.append(TakeRead(begin, env.radio_cycle(), status, switch, int(env.dut.irq_o.value)))
            if status & regs.STATUS_SWITCH_DONE and done is None:
                done = begin
                if stop_at_done:
                    break
            if done is not None and begin > done + TAKE_SLACK + 16:
                break
        self.takes.append(Take(stream, frame, reads, first_strobe))
        self.current[stream] = self.planned[stream][frame].applied_to(self.current[stream])
        return reads

    async def readback(self, stream, frame, pending):
        """CFG, GAIN and the pending registers after the take, then SWITCH_DONE and its interrupt cleared."""
        env = self.env
        cfg = self.current[stream]
        faults = []
        word = await env.read(regs.stream_reg(stream, regs.CFG))
        if word != cfg.cfg_word():
            faults.append(f"stream {stream}: CFG {word:#x} after the switch at frame {frame}, "
                          f"expected {cfg.cfg_word():#x}")
        gain = await env.read(regs.stream_reg(stream, regs.GAIN))
        if gain != pending.gain:
            faults.append(f"stream {stream}: GAIN {gain:#x} after the switch, expected {pending.gain:#x}")
        word = await env.read(regs.stream_reg(stream, regs.PENDING_CFG))
        if word != regs.pending_word(pending):
            faults.append(f"stream {stream}: PENDING_CFG {word:#x} after the switch, "
                          f"expected {regs.pending_word(pending):#x}")
        gain = await env.read(regs.stream_reg(stream, regs.PENDING_GAIN))
        if gain != pending.gain:
            faults.append(f"stream {stream}: PENDING_GAIN {gain:#x} after the switch, expected {pending.gain:#x}")
        faults += await self.clear_done(stream)
        self.faults += faults

    async def clear_done(self, stream):
        env = self.env
        faults = []
        await env.write(regs.stream_reg(stream, regs.STREAM_STATUS), regs.STATUS_SWITCH_DONE)
        await env.write(regs.IRQ_STATUS, regs.IRQ_SWITCH_DONE)
        await env.clocks(4)
        status = await env.stream_status(stream)
        if status & (regs.STATUS_SWITCH_DONE | regs.STATUS_SWITCH_CANCELLED):
            faults.append(f"stream {stream}: STATUS {status:#x} after SWITCH_DONE was cleared")
        irq = await env.read(regs.IRQ_STATUS)
        if irq & regs.IRQ_SWITCH_DONE or int(env.dut.irq_o.value):
            faults.append(f"IRQ_STATUS {irq:#x}, irq_o {env.dut.irq_o.value} after SWITCH_DONE was cleared")
        return faults

    # Quiet read of the zero-filled counters
    async def read_zero_filled(self):
        """Reads each stream's zero-filled counter after the zeros of the traffic are certainly counted and
        before the trailing zeros after the last message begin."""
        env = self.env
        trailing = min(self.epochs[self.last_frame + 1] + p.cfg.ta - LATE + GATE_GUARD for p in self.plans)
        start = trailing - 40 * len(self.plans) - 60
        if env.radio_cycle() > start:
            self.faults.append(f"setup: zero-filled counters due at cycle {start}, test at {env.radio_cycle()}")
        await env.wait_radio(start)
        self.zero_reads = {}
        for plan in self.plans:
            start = env.radio_cycle()
            value = await env.read_counter(regs.stream_counter(plan.stream, CNT_ZERO_FILLED))
            self.zero_reads[plan.stream] = (value, start, env.radio_cycle())
        if env.radio_cycle() >= trailing:
            self.faults.append(f"setup: zero-filled counters read until cycle {env.radio_cycle()}, past the "
                               f"first trailing gate at {trailing}")

    # Results
    async def finish(self, exact=True, underruns=(), expected_irq=0, checks=(), pcap="switch.pcap"):
        """Model comparison of every strobe, the counters, the register watch and the interrupts.

        With exact, no strobe may carry a last-guard zero. Otherwise the model's guard spans bound them."""
        env = self.env
        last = self.last_frame
        frames = last - self.arm_frame + 1
        await env.wait_radio(max(self.first_strobe(p.stream, last + 1) for p in self.plans) + 200)
        model = env.model()
        for stream, hold, release in underruns:
            model.underrun(stream, hold, release + REFILL)
        for stream, frame, cycle in self.flag_writes:
            model.flag_written(stream, frame, cycle)
        faults = self.faults + model.warnings
        log_model(model)

        guard_zeros = 0
        for plan in self.plans:
            s = plan.stream
            found, zeros, unsure, expected = check_strobes(env, model, s, frames)
            faults += found
            if exact:
                most = model.guard_most(s, expected)
                if most:
                    faults.append(f"stream {s}: model allows {most} last-guard zeros where none may be sent")
            else:
                faults += span_faults(model, s, expected, zeros)
            guard_zeros += sum(zeros)
            values, start, end = await read_stream_counters(env, s)
            if exact:
                faults += counter_faults(model, s, values, start, end, skip=(CNT_ZERO_FILLED,))
            else:
                faults += counter_faults(model, s, values, start, end,
                                         skip=(CNT_ZERO_FILLED, CNT_LAST_GUARD, CNT_SATURATED, CNT_ALIGN_ERROR))
                faults += saturation_faults(model, s, values)
                faults += guard_counter_faults(s, values, sum(zeros), unsure)
                errors = len(model.align_errors(s))
                if values[CNT_ALIGN_ERROR] != errors:
                    faults.append(f"stream {s}: alignment error counter {values[CNT_ALIGN_ERROR]}, expected {errors}")
            value, start, end = self.zero_reads[s]
            faults += counter_faults(model, s, [value] * 12, start, end,
                                     skip=[c for c in range(12) if c != CNT_ZERO_FILLED])
            if values[CLASS_MISPLACED]:
                faults.append(f"stream {s}: {values[CLASS_MISPLACED]} messages classed misplaced")
        faults += self.take_faults(model) + self.probe_faults(model)
        for check in checks:
            faults += check(model)
        faults += await check_port_counters(env, model)
        free = await env.read(regs.FREE_CELLS)
        if free != regs.NUM_CELLS:
            faults.append(f"FREE_CELLS {free} after every message played out")

        if guard_zeros:
            expected_irq |= regs.IRQ_LAST_GUARD
        if any(model.saturations.get(p.stream) for p in self.plans):
            expected_irq |= regs.IRQ_SATURATION
        faults += await irq_faults(env, env.dut, expected_irq, regs.IRQ_SWITCH_DONE)
        env.write_pcap(pcap)
        self.model = model
        report(env, faults)

    def take_faults(self, model):
        """Registers against the model's take window: before its earliest cycle ARM reads 1 and SWITCH_DONE 0,
        from 64 cycles after its latest the reverse, with the interrupt following SWITCH_DONE."""
        faults = []
        taken = {}
        for take in self.takes:
            s = take.stream
            windows = model.switch_take_windows(s)
            number = taken.get(s, 0)
            taken[s] = number + 1
            if number >= len(windows):
                faults.append(f"stream {s}: model takes {len(windows)} switches, the test watched more")
                continue
            earliest, latest = windows[number]
            if earliest < take.first_strobe:
                faults.append(f"stream {s}: model takes the switch at frame {take.frame} on cycle {earliest}, "
                              f"before the first strobe of the frame at {take.first_strobe}")
            if latest < earliest:
                faults.append(f"stream {s}: model's take window for frame {take.frame} runs from cycle "
                              f"{earliest} back to {latest}")
            done = next((r for r in take.reads if r.status & regs.STATUS_SWITCH_DONE), None)
            cocotb.log.info(f"stream {s}: switch at frame {take.frame} taken from cycle {earliest} to {latest}, "
                            f"first strobe {take.first_strobe}, {len(take.reads)} register reads from "
                            f"{take.reads[0].begin} to {take.reads[-1].end}, SWITCH_DONE first read 1 from cycle "
                            f"{None if done is None else done.begin} to {None if done is None else done.end}")
            before = [r for r in take.reads if r.end < earliest]
            after = [r for r in take.reads if r.begin > latest + TAKE_SLACK]
            if not before:
                faults.append(f"stream {s}: no register read ended before the take at cycle {earliest}")
            if done is None:
                faults.append(f"stream {s}: SWITCH_DONE never read 1 after the switch at frame {take.frame}")
            armed = regs.SWITCH_ARM | take.frame
            for r in before:
                if r.status & regs.STATUS_SWITCH_DONE or r.switch != armed or r.irq:
                    faults.append(f"stream {s}: read from cycle {r.begin} to {r.end} before the take at {earliest}: "
                                  f"STATUS {r.status:#x}, SWITCH {r.switch:#x}, irq_o {r.irq}, "
                                  f"expected SWITCH {armed:#x}, SWITCH_DONE and irq_o 0")
                    break
            for r in after:
                irq_due = r.begin > latest + TAKE_SLACK + 4
                if not r.status & regs.STATUS_SWITCH_DONE or r.switch != take.frame or (irq_due and not r.irq):
                    faults.append(f"stream {s}: read from cycle {r.begin} to {r.end}, more than {TAKE_SLACK} "
                                  f"cycles after the take at {latest}: STATUS {r.status:#x}, SWITCH {r.switch:#x}, "
                                  f"irq_o {r.irq}, expected SWITCH {take.frame:#x} and SWITCH_DONE and irq_o 1")
                    break
            if any(r.status & regs.STATUS_SWITCH_CANCELLED for r in take.reads):
                faults.append(f"stream {s}: SWITCH_CANCELLED read 1 around the switch at frame {take.frame}")
        for s in taken:
            if len(model.switch_taken(s)) != taken[s]:
                faults.append(f"stream {s}: model takes {len(model.switch_taken(s))} switches, "
                              f"the test armed {taken[s]}")
        return faults

    def send_probe(self, plan, frame, index, klass):
        """Sends a copy of a message of the stream now, which must get class `klass`."""
        message = self.message(plan.stream, frame, index)
        self.env.send(plan.port, packet_of(plan, message))
        self.probes.append((plan.stream, self.env.radio_cycle(), message, klass))

    def probe_faults(self, model):
        """The model must class every probe as the test needs, so that its counters check that class."""
        faults = []
        for stream, sent, message, klass in self.probes:
            got = [k for arrival, k, seq in model.classes(stream) if seq == message.seq and 0 <= arrival - sent < 400]
            if got != [klass]:
                faults.append(f"stream {stream}: model classes the copy of frame {message.frame} index "
                              f"{message.index} sent at cycle {sent} as {got}, the test needs {klass}")
        return faults


async def start(dut, seed):
    env, first, faults = await bring_up(dut, P)
    return Bench(env, first, faults, seed)


def engine_plans():
    """Eight streams at 3/2 from 122.88 Msps, which fill the engine."""
    packings = [PACK_16, PACK_BFP9, PACK_BFP12]
    plans = []
    for n in range(8):
        cfg = StreamConfig(rate=0, packing=packings[n % 3], L=3, M=2, coef_set=0 if n % 2 else 6, K=n % 5,
                           early=EARLY, late=LATE, ta=60 + 150 * n, gain=0x20000 - 0x800 * n)
        plans.append(StreamPlan(n, cfg, n % 2, 0x0700 + n, n, 168, amplitude=AMPLITUDE))
    return plans


def engine_sets():
    return {0: design_taps(3, 2, 48), 6: design_taps(3, 2, 33)}


def budget_faults(bench, stream, pending):
    running = [(p.cfg, pending if p.stream == stream else None) for p in bench.plans]
    if not budget_ok(running):
        return [f"setup: the switch of stream {stream} to {pending} exceeds the engine budget"]
    return []


async def engine_switch(bench, pending, coefs, plans=None):
    """Stream 3 of eight full-engine streams is armed to switch two frames after the arm frame."""
    plans = plans or engine_plans()
    await bench.program(plans, {**engine_sets(), **coefs})
    if block_load((p.cfg.rate, p.cfg.M) for p in plans) != 1:
        bench.faults.append("setup: the streams do not fill the engine exactly")
    bench.faults += budget_faults(bench, 3, pending)
    return await bench.arm_now(3, pending)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_switch_coef_full_engine(dut):
    """Stream 3 of eight 3/2 streams at 122.88 Msps changes its coefficient set and gain at frame S.

    The engine stays exactly full through the switch, and every strobe of every stream must carry its exact
    sample on its cycle, so not one last-guard zero is sent."""
    bench = await start(dut, 201)
    pending = PendingConfig(rate=0, L=3, M=2, coef_set=2, gain=0x1B000)
    frame = await engine_switch(bench, pending, {2: matched_taps(3, 2, 40, output_delay(3, 2, 48))})
    bench.traffic(frame + 2)
    await bench.watch_take(3, frame)
    await bench.readback(3, frame, pending)
    await bench.read_zero_filled()
    await bench.finish(pcap="switch_coef_full_engine.pcap")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_switch_ratio_full_engine(dut):
    """Stream 3 of eight 3/2 streams at 122.88 Msps goes to 3/1 at 61.44 Msps at frame S.

    All three block rates of the switch are 1/8, so the engine stays full and every strobe is exact. A switch
    to 3/1 at 122.88 Msps would need 1/4 and is refused first."""
    bench = await start(dut, 202)
    stream = 3
    env = bench.env
    greedy = PendingConfig(rate=0, L=3, M=1, coef_set=2, gain=0x1E000)
    pending = PendingConfig(rate=1, L=3, M=1, coef_set=2, gain=0x1E000)
    coefs = {2: matched_taps(3, 1, 24, output_delay(3, 2, 48))}
    plans = engine_plans()
    await bench.program(plans, {**engine_sets(), **coefs})
    if not budget_faults(bench, stream, greedy):
        bench.faults.append("setup: the switch meant to be refused fits the engine budget")
    now = await env.frame_now()
    await env.set_pending(stream, greedy)
    await env.arm_switch(stream, (now + 8) & 0xFFFF, refused=True)
    armed = await env.read(regs.stream_reg(stream, regs.SWITCH))
    if armed & regs.SWITCH_ARM:
        bench.faults.append(f"stream {stream}: SWITCH {armed:#x} after a refused arm")

    bench.faults += budget_faults(bench, stream, pending)
    frame = await bench.arm_now(stream, pending)
    bench.traffic(frame + 2)
    await bench.watch_take(stream, frame)
    await bench.readback(stream, frame, pending)
    await bench.read_zero_filled()
    await bench.finish(pcap="switch_ratio_full_engine.pcap")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_switch_spare_engine(dut):
    """One stream goes from 4/1 at 30.72 Msps to 3/2 at 122.88 Msps at frame S and back a few frames later.

    While the first switch is armed, writes to the pending registers, to SWITCH and to the pending set are
    refused. Every strobe is exact and on its cycle."""
    bench = await start(dut, 203)
    stream = 5
    env = bench.env
    cfg = StreamConfig(rate=2, packing=PACK_16, L=4, M=1, coef_set=3, K=5, early=EARLY, late=LATE, ta=300,
                       gain=0x1C000)
    plan = StreamPlan(stream, cfg, 1, 0x0505, 4, 42, amplitude=AMPLITUDE)
    await bench.program([plan], {3: design_taps(4, 1, 40), 1: matched_taps(3, 2, 36, output_delay(4, 1, 40))})
    up = PendingConfig(rate=0, L=3, M=2, coef_set=1, gain=0x21000)
    down = PendingConfig(rate=2, L=4, M=1, coef_set=3, gain=0x1D000)
    frame = await bench.arm_now(stream, up)
    back = bench.plan_rearm(stream, frame, down, span=400)
    bench.traffic(back + 2)

    # write protection while armed
    await env.write(regs.stream_reg(stream, regs.PENDING_CFG), regs.pending_word(down), refused=True)
    await env.write(regs.stream_reg(stream, regs.PENDING_GAIN), 0x10000, refused=True)
    await env.write(regs.stream_reg(stream, regs.SWITCH), regs.SWITCH_ARM | (frame + 1), refused=True)
    await env.write(regs.stream_reg(stream, regs.SWITCH), frame, refused=True)
    await env.write(regs.tap(1, 20), 0x155, refused=True)
    await env.write(regs.tap_count(1), 12, refused=True)
    armed = await env.read(regs.stream_reg(stream, regs.SWITCH))
    if armed != regs.SWITCH_ARM | frame:
        bench.faults.append(f"stream {stream}: SWITCH {armed:#x} while armed, expected {regs.SWITCH_ARM | frame:#x}")

    await bench.watch_take(stream, frame)
    await bench.readback(stream, frame, up)
    # ARM clear is refused with no switch armed as well
    await env.write(regs.stream_reg(stream, regs.SWITCH), back, refused=True)
    await bench.rearm(stream, back)
    await bench.watch_take(stream, back)
    await bench.readback(stream, back, down)
    await bench.read_zero_filled()
    await bench.finish(pcap="switch_spare_engine.pcap")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_switch_second_arm(dut):
    """A second switch is armed as soon as SWITCH_DONE shows the first taken, for the earliest frame allowed.

    Stream 2 goes from 3/2 at 122.88 Msps to 3/1 at 61.44 Msps at S1, the first frame after its arm frame, and
    on to 4/1 at 30.72 Msps at S2, after an arm for S2 - 1 is refused. Late copies of messages of frame S1 - 1
    at sample indices past N_in of both later rates arrive after the second arm and after the second take, and
    one of frame S1 past N_in of the last rate after the second take. Each must be classed late by the rate of
    its own frame, not misplaced."""
    bench = await start(dut, 204)
    stream = 2
    env = bench.env
    cfg = StreamConfig(rate=0, packing=PACK_BFP12, L=3, M=2, coef_set=1, K=2, early=EARLY, late=LATE, ta=420)
    plan = StreamPlan(stream, cfg, 0, 0x0302, 1, 84, amplitude=AMPLITUDE)
    delay = output_delay(3, 2, 36)
    await bench.program([plan], {1: design_taps(3, 2, 36), 4: matched_taps(3, 1, 24, delay),
                                 5: matched_taps(4, 1, 40, delay)})
    middle = PendingConfig(rate=1, L=3, M=1, coef_set=4, gain=0x1E800)
    slow = PendingConfig(rate=2, L=4, M=1, coef_set=5, gain=0x22000)
    first = await bench.arm_now(stream, middle, later=0)
    if first != bench.arm_frame + 1:
        bench.faults.append(f"setup: first switch at frame {first}, arm frame {bench.arm_frame}")
    second = bench.plan_rearm(stream, first, slow, strict=True)
    bench.traffic(second + 2)

    await bench.watch_take(stream, first, stop_at_done=True)
    await bench.rearm(stream, second, refused_first=True)
    cfg_word = await env.read(regs.stream_reg(stream, regs.CFG))
    if cfg_word != bench.current[stream].cfg_word():
        bench.faults.append(f"stream {stream}: CFG {cfg_word:#x} after the first switch, "
                            f"expected {bench.current[stream].cfg_word():#x}")
    gain = await env.read(regs.stream_reg(stream, regs.GAIN))
    if gain != middle.gain:
        bench.faults.append(f"stream {stream}: GAIN {gain:#x} after the first switch, expected {middle.gain:#x}")
    bench.faults += await bench.clear_done(stream)

    # N_in is 336 in frame S1 - 1, 168 in S1 and 84 from S2 on
    await env.clocks(200)
    bench.send_probe(plan, first - 1, 252, CLASS_LATE)
    await bench.watch_take(stream, second)
    await bench.readback(stream, second, slow)
    bench.send_probe(plan, first - 1, 168, CLASS_LATE)
    await env.clocks(200)
    bench.send_probe(plan, first, 84, CLASS_LATE)
    await bench.read_zero_filled()
    await bench.finish(pcap="switch_second_arm.pcap")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_switch_lost_first(dut):
    """The first message of frame S1 is lost, and messages of frames S1 and S2 overtake the last of the frame
    before.

    Stream 6 goes from 3/2 at 122.88 Msps to 3/1 at 61.44 Msps at S1 and back at S2. The sample that carries the
    switch flag at S1 comes from a zero run. The second message of S1 goes out with a lead near the early limit
    and the last of S1 - 1 with one near the late limit, so it arrives first, and at S2 the first two messages
    overtake the last of S2 - 1 the same way. The zero-filled counter is read exactly between the lost
    message's zeros and the trailing zeros."""
    bench = await start(dut, 205)
    stream = 6
    env = bench.env
    cfg = StreamConfig(rate=0, packing=PACK_BFP9, L=3, M=2, coef_set=7, K=1, early=EARLY, late=LATE, ta=250,
                       gain=0x1F000)
    plan = StreamPlan(stream, cfg, 1, 0x0206, 9, 84, amplitude=AMPLITUDE)
    await bench.program([plan], {7: design_taps(3, 2, 42), 2: matched_taps(3, 1, 30, output_delay(3, 2, 42))})
    down = PendingConfig(rate=1, L=3, M=1, coef_set=2, gain=0x20000)
    up = PendingConfig(rate=0, L=3, M=2, coef_set=7, gain=0x1C800)
    first = await bench.arm_now(stream, down)
    second = bench.plan_rearm(stream, first, up, span=400)
    overtaking = [((first, 84), (first - 1, 252)), ((second, 0), (second - 1, 84)), ((second, 84), (second - 1, 84))]
    leads = {}
    for ahead, behind in overtaking:
        leads[(stream, *ahead)] = EARLY - EDGE
        leads[(stream, *behind)] = LATE + EDGE
    bench.traffic(second + 2, leads=leads, skip={(stream, first, 0)})

    await bench.watch_take(stream, first)
    await bench.readback(stream, first, down)
    await bench.rearm(stream, second)
    await bench.watch_take(stream, second)
    await bench.readback(stream, second, up)
    await bench.read_zero_filled()

    arrivals = {bytes(a.data): a.time for a in env.mac_monitor.arrivals}

    def arrival(frame, index):
        return arrivals.get(bytes(packet_of(plan, bench.message(stream, frame, index))))

    for ahead, behind in overtaking:
        if None in (arrival(*ahead), arrival(*behind)) or arrival(*ahead) >= arrival(*behind):
            bench.faults.append(f"setup: frame {ahead[0]} index {ahead[1]} arrived at cycle {arrival(*ahead)}, "
                                f"not before frame {behind[0]} index {behind[1]} at {arrival(*behind)}")
    await bench.finish(pcap="switch_lost_first.pcap")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_switch_late_after(dut):
    """The last message of frame S - 1 is held back until the switch has been taken.

    Stream 1 goes from 3/2 at 122.88 Msps to 3/1 at 61.44 Msps. The message starts at sample 252, inside N_in
    of its own frame (336) but past that of the new rate (168), so it must be classed late and its positions
    zero-filled under the old configuration. A late copy of a message of frame S - 2 at sample 168 follows."""
    bench = await start(dut, 206)
    stream = 1
    cfg = StreamConfig(rate=0, packing=PACK_16, L=3, M=2, coef_set=0, K=3, early=EARLY, late=LATE, ta=700)
    plan = StreamPlan(stream, cfg, 0, 0x0111, 3, 84, amplitude=AMPLITUDE)
    await bench.program([plan], {0: design_taps(3, 2, 48), 6: matched_taps(3, 1, 24, output_delay(3, 2, 48))})
    pending = PendingConfig(rate=1, L=3, M=1, coef_set=6, gain=0x18000)
    frame = await bench.arm_now(stream, pending)
    bench.traffic(frame + 2, skip={(stream, frame - 1, 252)})

    await bench.watch_take(stream, frame)
    bench.send_probe(plan, frame - 1, 252, CLASS_LATE)
    await bench.env.clocks(200)
    bench.send_probe(plan, frame - 2, 168, CLASS_LATE)
    await bench.readback(stream, frame, pending)
    await bench.read_zero_filled()
    await bench.finish(pcap="switch_late_after.pcap")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_switch_underrun(dut):
    """Stream 3 of eight full-engine streams runs dry across the sample that carries the switch flag, twice.

    Stream 3 goes from 3/2 at 122.88 Msps to 4/1 at 30.72 Msps at S1, which leaves the engine a spare 1/16, and
    back at S2, which fills it again. The testbench shows unpack a full sample FIFO for stream 3 from shortly
    before the flagged sample would enter it until the stream strobes a zero, and some cycles more. Last-guard
    zeros may fall only within the model's bound, taken with the configuration that gives the later end, and
    every other strobe of every stream is exact.

    The take waits for the flagged block to land. We watch unpack's FIFO writes for the word that carries the
    switch flag, and the model takes the switch no earlier than that write plus the crossing, M + 1 cycles to
    the grant and 16 to the landing, and no earlier than the first strobe of S. It takes it no later than the
    first strobe after the underrun's guard span, which carries its own output. SWITCH_DONE must read 0 up to
    the earliest take and 1 from 64 cycles after the latest."""
    bench = await start(dut, 207)
    stream = 3
    env = bench.env
    plans = engine_plans()
    home = plans[stream].cfg
    down = PendingConfig(rate=2, L=4, M=1, coef_set=2, gain=0x1A000)
    up = PendingConfig(rate=0, L=3, M=2, coef_set=home.coef_set, gain=home.gain)
    first = await engine_switch(bench, down, {2: matched_taps(4, 1, 40, output_delay(3, 2, 48))})
    second = bench.plan_rearm(stream, first, up, span=400)
    bench.traffic(second + 2)

    # Each hold starts before the flagged sample can have entered the FIFO, that is more than 64 inputs, the
    # output buffer and the grant latency ahead of the first strobe of S, so the FIFO runs dry on the inputs
    # before the flag.
    underruns = []
    for frame, extra in ((first, 150), (second, 300)):
        cfg = bench.current[stream]
        strobe = bench.first_strobe(stream, frame)
        ahead = 64 * cfg.cps + -(-32 * cfg.M * cfg.cps // cfg.L) + 100
        watch = cocotb.start_soon(bench.watch_take(stream, frame))
        await env.wait_radio(strobe - ahead)
        flagged = cocotb.start_soon(flag_write(env, stream, ahead + DRY_LIMIT + extra + 2 * REFILL))
        hold, dry, release = await run_dry(env, stream, extra)
        underruns.append((stream, hold, release))
        written, tagged = await flagged
        cocotb.log.info(f"stream {stream}: writes held from {hold}, first zero at {dry}, released at {release}, "
                        f"flagged word written at {written}, first strobe of frame {frame} at {strobe}")
        if dry is None:
            bench.faults.append(f"stream {stream}: no zero after the hold at cycle {hold}")
        if written is None or not release <= written:
            bench.faults.append(f"setup: the flagged word of frame {frame} was written at cycle {written}, "
                                f"not after the release at {release}")
        else:
            bench.flag_writes.append((stream, frame, written))
        if written is not None and not tagged:
            bench.faults.append(f"stream {stream}: the word with the switch flag of frame {frame} lacks the frame "
                                f"tag on the flagged lane")
        if not hold < strobe < release:
            bench.faults.append(f"setup: the hold from {hold} to {release} does not span the first strobe of "
                                f"frame {frame} at {strobe}")
        await watch
        await bench.readback(stream, frame, bench.planned[stream][frame])
        if frame == first:
            await bench.rearm(stream, second)
    await bench.read_zero_filled()
    await bench.finish(exact=False, underruns=underruns, pcap="switch_underrun.pcap")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_switch_early_pulse(dut):
    """The pulse of frame S comes 24 cycles early on eight full-engine streams while two of them switch at S.

    The early pulse cuts 9 outputs of a 3/2 frame. Stream 3 goes from 3/2 at 122.88 Msps to 3/1 at 61.44 Msps
    with a delay drop of 3, so every output of the new blocks at the end of frame S - 1 is cut. Stream 4 only
    changes its coefficient set and gain, with a delay drop of 12, so the first three of those outputs are
    strobed and the rest are cut. The cut frame and the new frame differ in configuration, so the exact case
    does not apply, and last-guard zeros may fall from the first strobe of S to the end the model takes from
    the configuration that gives the later bound. Every other strobe of every stream is exact."""
    bench = await start(dut, 208)
    plans = engine_plans()
    plans[4].cfg.K = 12
    faster = PendingConfig(rate=1, L=3, M=1, coef_set=2, gain=0x19000)
    other = PendingConfig(rate=0, L=3, M=2, coef_set=5, gain=0x1D800)
    frame = await engine_switch(bench, faster, {2: matched_taps(3, 1, 24, output_delay(3, 2, 48)),
                                                5: matched_taps(3, 2, 40, output_delay(3, 2, 33))}, plans)
    await bench.arm_now(4, other, frame=frame)
    await bench.early_pulse(frame, 24)
    bench.traffic(frame + 2)
    await bench.watch_take(3, frame)
    await bench.readback(3, frame, faster)
    bench.current[4] = other.applied_to(bench.current[4])
    await bench.env.wait_radio(bench.first_strobe(4, frame) + TAKE_SLACK)
    await bench.readback(4, frame, other)
    await bench.read_zero_filled()

    def cuts(model):
        found = {s: [(e.cut, e.exact) for e in model.early_pulses[s]] for s in (3, 4)}
        if found != {3: [(9, False)], 4: [(9, False)]}:
            return [f"model takes the early pulse as {found} (cut outputs, exact case), the test needs 9 cut "
                    "outside the exact case"]
        return []

    await bench.finish(exact=False, expected_irq=regs.IRQ_ALIGN_ERROR, checks=[cuts], pcap="switch_early_pulse.pcap")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_switch_phase_full_engine(dut):
    """Stream 3 of eight 3/2 streams at 122.88 Msps moves its phase from 0 to 1 at frame S and changes nothing
    else.

    Stream 3 runs on the 33-tap set, which leaves room for the phase. The engine stays exactly full, every
    strobe of every stream is exact and on its cycle, and CFG shows the new phase after the take."""
    bench = await start(dut, 209)
    plans = engine_plans()
    home = plans[3].cfg
    home.coef_set = 6
    pending = PendingConfig(rate=0, L=3, M=2, coef_set=home.coef_set, gain=home.gain, phase=1)
    frame = await engine_switch(bench, pending, {}, plans)
    bench.traffic(frame + 2)
    await bench.watch_take(3, frame)
    await bench.readback(3, frame, pending)
    phase = (await bench.env.read(regs.stream_reg(3, regs.CFG)) & regs.PHASE_MASK) >> regs.PHASE_SHIFT
    if phase != 1:
        bench.faults.append(f"stream 3: CFG phase {phase} after the switch, expected 1")
    await bench.read_zero_filled()
    await bench.finish(pcap="switch_phase_full_engine.pcap")
