"""Testbench pieces for the aligner: field packing, a resampler stand-in and the output checker."""

import random
from collections import namedtuple

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import resampler as model

NUM_STREAMS = 8
RATIO_MAX = 8
ACC_W = 40
ACC_MASK = (1 << ACC_W) - 1
SAMPLE_W = 16
RATIO_W = 4
OBUF_DEPTH = 32
D_ALIGN = 64
CPS = {0: 4, 1: 8, 2: 16}
CFG_FIELDS = ("rate", 2), ("packing", 2), ("interp", 4), ("decim", 4), ("coef_set", 3), \
    ("phase", 3), ("delay_drop", 6), ("early", 24), ("late", 24), ("ta", 24), ("arm", 16), \
    ("gain", 18)
CFG_W = sum(w for _, w in CFG_FIELDS)
SWITCH_FIELDS = ("rate", 2), ("interp", 4), ("decim", 4), ("coef_set", 3), ("phase", 3), \
    ("gain", 18)
SWITCH_W = sum(w for _, w in SWITCH_FIELDS)
FRAME_W = 16
EVENT_LAST_GUARD, EVENT_SATURATED, EVENT_ALIGN_ERROR, EVENT_ARM_MISSED, EVENT_SWITCH_TAKEN = range(5)
RADIO_EVENTS = 5
GRANT_LATENCY = 16
CLEAR_CYCLES = 16
CLOCK_PS = 2034

# One block of the stand-in's plan
Block = namedtuple("Block", "frame within interp decim cadence segment first tagged")


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def pack_cfg(cfg):
    value = 0
    for name, width in CFG_FIELDS:
        value = (value << width) | (cfg.get(name, 0) & ((1 << width) - 1))
    return value


def pack_switch(values):
    value = 0
    for name, width in SWITCH_FIELDS:
        value = (value << width) | (values.get(name, 0) & ((1 << width) - 1))
    return value


def unpack_fields(value, fields):
    result = {}
    for name, width in reversed(fields):
        result[name] = value & ((1 << width) - 1)
        value >>= width
    return result


def ceil_div(a, b):
    return -(-a // b)


def pack_block(stream, count, tag, i_sums, q_sums, switched=False):
    value = (stream << (RATIO_W + 2)) | (count << 2) | (int(tag) << 1) | int(switched)
    for sums in (i_sums, q_sums):
        for lane in reversed(range(RATIO_MAX)):
            word = sums[lane] if lane < len(sums) else 0
            value = (value << ACC_W) | (word & ACC_MASK)
    return value


class StreamSource:
    """One stream of the resampler stand-in: its output sequence cut into blocks.

    Every frame from the arm frame on has N_in / M blocks of L outputs with the configuration of
    that frame, so a switch at frame S starts new blocks at the flagged block, sample 0 of S.
    """

    def __init__(self, index, rate, interp, decim, delay_drop, ta, gain, arm, y_i, y_q, period,
                 lead=None):
        self.index = index
        self.rate = rate
        self.interp = interp
        self.decim = decim
        self.delay_drop = delay_drop
        self.ta = ta
        self.gain = gain
        self.arm = arm
        self.y_i = y_i
        self.y_q = y_q
        self.period = period
        self.cps = CPS[rate]
        self.cadence = decim * self.cps
        assert period % self.cadence == 0
        self.n_out = period * interp // self.cadence
        self.blocks_per_frame = self.n_out // interp
        self.lead = lead
        self.hold_until = {}
        self.switches = []
        self._plan = None
        self.reset()

    def reset(self):
        self.block = 0
        self.outstanding = 0
        self.next_action = 0
        self.skipped = 0
        self.granted = 0
        self.taken = 0
        self.notices = []
        self.skips = []

    def add_switch(self, frame, rate, interp, decim, gain, coef_set=0):
        """Frame S and the values of a switch, in the order they are taken."""
        self.switches.append({"frame": frame, "rate": rate, "interp": interp, "decim": decim,
                              "gain": gain, "coef_set": coef_set})
        self._plan = None

    def setting(self, frame):
        """Segment number and values in force for a frame, 0 before the first switch."""
        segment, values = 0, {"rate": self.rate, "interp": self.interp, "decim": self.decim,
                              "gain": self.gain}
        for number, switch in enumerate(self.switches, 1):
            if frame >= switch["frame"]:
                segment, values = number, switch
        return segment, values

    def frame_ratio(self, frame):
        values = self.setting(frame)[1]
        return values["interp"], values["decim"], CPS[values["rate"]]

    def frame_outputs(self, frame):
        interp, decim, cps = self.frame_ratio(frame)
        return self.period * interp // (decim * cps)

    def frame_base(self, frame):
        """Index in the output sequence of output 0 of the frame, before the delay drop."""
        return sum(self.frame_outputs(f) for f in range(self.arm, frame))

    def gain_at(self, index):
        """Gain of the block that computed an output, from its segment."""
        gain = self.gain
        for switch in self.switches:
            if index >= self.frame_base(switch["frame"]):
                gain = switch["gain"]
        return gain

    def plan(self):
        if self._plan is None:
            blocks = []
            first = 0
            frame = self.arm
            while True:
                segment, values = self.setting(frame)
                cadence = values["decim"] * CPS[values["rate"]]
                for within in range(self.period // cadence):
                    if first + values["interp"] > len(self.y_i):
                        self._plan = blocks
                        return blocks
                    blocks.append(Block(frame, within, values["interp"], values["decim"], cadence,
                                        segment, first, within == 0))
                    first += values["interp"]
                frame += 1
        return self._plan

    def current(self):
        plan = self.plan()
        return plan[self.block] if self.block < len(plan) else None

    def switched(self, block, armed):
        """The real resampler marks blocks of a pending switch only while the aligner is armed."""
        return armed and block.segment > self.taken

    def cfg(self):
        return {"rate": self.rate, "interp": self.interp, "decim": self.decim,
                "delay_drop": self.delay_drop, "ta": self.ta, "arm": self.arm, "gain": self.gain}

    def block_sums(self, block):
        return self.y_i[block.first:block.first + block.interp], \
            self.y_q[block.first:block.first + block.interp]

    def available(self, cycle, timing):
        """Inputs of a block arrive a fixed lead ahead of their air time, judged on the latest pulse."""
        if cycle < self.hold_until.get(self.block, 0):
            return False
        block = self.current()
        if block is None:
            return False
        if self.lead is None:
            return True
        air = timing.frame_air(block.frame)
        if air is None:
            return False
        air += block.within * block.cadence + self.ta
        return cycle >= air - self.lead


class PulseTiming:
    """Frame pulses as the testbench drives them, and the epoch view the stand-in uses."""

    def __init__(self):
        self.pulses = {}
        self.latest = None

    def add(self, frame, cycle):
        self.pulses[frame] = cycle
        self.latest = (frame, cycle)

    def frame_air(self, frame):
        if self.latest is None:
            return None
        last_frame, last_cycle = self.latest
        period = self.period
        return last_cycle + (frame - last_frame) * period


class StopSequence:
    """Cycle model of each stream's run, arm and stop sequence, checked against the run
    acknowledge, the resampler run level and the FIFO flush at every clock.

    A run rise in idle captures the arm frame and arms, or goes to missed if that frame has
    started. Armed becomes run at the frame start of the arm frame. A fall of run or a packet
    reset sends a busy stream to clear, which returns to idle after CLEAR_CYCLES cycles. The
    acknowledge is high in every state but idle.
    """

    def __init__(self, bench):
        self.bench = bench
        self.state = ["idle"] * NUM_STREAMS
        self.count = [0] * NUM_STREAMS
        self.arm = [0] * NUM_STREAMS
        self.moves = {s: [] for s in range(NUM_STREAMS)}
        self.last_frame = bench.frame
        self.last_ack = 0
        self.checked = 0
        bench.probes.append(self)

    def _edge(self, stream, run, clear, frame_start, frame, cfg):
        state = self.state[stream]
        if state == "idle":
            if run and not clear:
                self.arm[stream] = cfg["arm"]
                distance = (cfg["arm"] - frame) & 0xFFFF
                state = "missed" if distance == 0 or distance >> (FRAME_W - 1) else "armed"
        elif state == "clear":
            if self.count[stream] == 0:
                state = "idle"
            else:
                self.count[stream] -= 1
        else:
            if state == "armed" and frame_start and frame == self.arm[stream]:
                state = "run"
            if not run or clear:
                state = "clear"
                self.count[stream] = CLEAR_CYCLES - 1
        return state

    def __call__(self):
        bench = self.bench
        # Inputs of the clock edge just passed, and the frame start the time base gave there
        run = bench.driven["run_i"]
        clear = bench.driven["pkt_in_reset_i"]
        frame_start = (bench.cycle - 2) in bench.pulse_at
        cfg = bench.driven["stream_cfg_i"]
        ack = bench.read("run_ack_o")
        active = bench.read("src_run_o")
        flush = bench.read("fifo_flush_o")
        for s in range(NUM_STREAMS):
            fields = unpack_fields(cfg >> (CFG_W * s) & ((1 << CFG_W) - 1), CFG_FIELDS)
            state = self._edge(s, run >> s & 1, clear, frame_start, self.last_frame, fields)
            if state != self.state[s]:
                self.moves[s].append((bench.cycle, self.state[s], state))
                self.state[s] = state
            want = (int(state != "idle"), int(state in ("armed", "run")),
                    int(state in ("idle", "clear")))
            seen = (ack >> s & 1, active >> s & 1, flush >> s & 1)
            if seen != want:
                bench.violations.append(f"stream {s} in {state} at cycle {bench.cycle}: ack, run"
                                        f" and flush {seen}, model {want}")
            if (self.last_ack >> s & 1) and not (ack >> s & 1) and state != "idle":
                bench.violations.append(f"stream {s}: acknowledge fell in {state} at cycle"
                                        f" {bench.cycle}")
        self.last_frame = bench.frame
        self.last_ack = ack
        self.checked += 1

    def move_kinds(self, stream):
        return {(old, new) for _, old, new in self.moves[stream]}


class ArmDropper:
    """Lowers a stream's arm a few cycles after its switch is taken, as the registers would."""

    def __init__(self, bench, delay=12):
        self.bench = bench
        self.delay = delay
        bench.probes.append(self)

    def __call__(self):
        for s in range(NUM_STREAMS):
            taken = self.bench.events[s][EVENT_SWITCH_TAKEN]
            if taken and self.bench.cycle == taken[-1] + self.delay:
                self.bench.set_arm(s, 0)


class AlignBench:
    """Clock, reset, pulses, resampler stand-in and output capture around tb_align."""

    def __init__(self, dut, seed, period):
        self.dut = dut
        self.rng = random.Random(seed)
        self.period = period
        self.streams = {}
        self.timing = PulseTiming()
        self.timing.period = period
        self.cycle = 0
        self.frame = 0xFFFF
        self.pipe = []
        self.round_robin = 0
        self.strobes = {s: [] for s in range(NUM_STREAMS)}
        self.events = {s: [[] for _ in range(RADIO_EVENTS)] for s in range(NUM_STREAMS)}
        self.switch_inputs = {"arm": 0, "cfg": {}, "frame": {}}
        self.shadow_changes = {s: [] for s in range(NUM_STREAMS)}
        self.armed_changes = {s: [] for s in range(NUM_STREAMS)}
        self.watch_shadow = False
        self.probes = []
        self.last_shadow = None
        self.last_armed = 0
        self.run = 0
        self.pulse_at = set()
        self.pkt_reset_cycles = set()
        self.max_cycles = 0
        self.violations = []
        self.release_total = {s: 0 for s in range(NUM_STREAMS)}
        self.driven = {}
        self.handles = {}
        self.src_latency = None

    def drive(self, name, value):
        """Write an input only when it changes, handle writes dominate the run time."""
        if self.driven.get(name) != value:
            self.driven[name] = value
            self.handle(name).value = value

    def read(self, name):
        return int(self.handle(name).value)

    def handle(self, name):
        if name not in self.handles:
            self.handles[name] = getattr(self.dut, name)
        return self.handles[name]

    async def start(self):
        dut = self.dut
        Clock(dut.clk_i, CLOCK_PS, unit="ps").start()
        dut.rst_ni.value = 0
        dut.pkt_in_reset_i.value = 0
        dut.frame_pulse_i.value = 0
        dut.period_i.value = 0
        dut.period_valid_i.value = 0
        dut.stream_cfg_i.value = 0
        dut.run_i.value = 0
        dut.block_valid_i.value = 0
        dut.block_i.value = 0
        dut.skip_done_i.value = 0
        dut.grant_notice_i.value = 0
        dut.grant_switched_i.value = 0
        self.reset_switch_inputs()
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)
        dut.period_i.value = self.period
        dut.period_valid_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.period_valid_i.value = 0
        self.driven = {"pkt_in_reset_i": 0, "frame_pulse_i": 0, "stream_cfg_i": 0, "run_i": 0,
                       "block_valid_i": 0, "block_i": 0, "skip_done_i": 0, "grant_notice_i": 0,
                       "grant_switched_i": 0, "switch_arm_i": 0, "switch_cfg_i": 0,
                       "switch_frame_i": 0}
        self.cycle = self.read("cycle_o")
        self.src_latency = self.read("src_latency_o")

    def reset_switch_inputs(self):
        for name in ("switch_arm_i", "switch_cfg_i", "switch_frame_i"):
            self.handle(name).value = 0

    def set_switch(self, stream, frame, values):
        """Switch values and frame S of a stream, held while its arm is high."""
        self.switch_inputs["cfg"][stream] = pack_switch(values)
        self.switch_inputs["frame"][stream] = frame & 0xFFFF
        cfg = 0
        frames = 0
        for s in reversed(range(NUM_STREAMS)):
            cfg = (cfg << SWITCH_W) | self.switch_inputs["cfg"].get(s, 0)
            frames = (frames << FRAME_W) | self.switch_inputs["frame"].get(s, 0)
        self.drive("switch_cfg_i", cfg)
        self.drive("switch_frame_i", frames)

    def set_arm(self, stream, level):
        if level:
            self.switch_inputs["arm"] |= 1 << stream
        else:
            self.switch_inputs["arm"] &= ~(1 << stream)
        self.drive("switch_arm_i", self.switch_inputs["arm"])

    def shadow_of(self, stream):
        value = int(self.dut.shadow_cfg_o.value) >> (CFG_W * stream)
        return unpack_fields(value & ((1 << CFG_W) - 1), CFG_FIELDS)

    def switch_cfg_of(self, stream):
        value = int(self.dut.switch_cfg_o.value) >> (SWITCH_W * stream)
        return unpack_fields(value & ((1 << SWITCH_W) - 1), SWITCH_FIELDS)

    def _watch_switch(self):
        """Cycles in which a stream's shadow or armed state changes."""
        if not self.watch_shadow:
            return
        shadow = int(self.dut.shadow_cfg_o.value)
        armed = self.read("switch_armed_o")
        mask = (1 << CFG_W) - 1
        for s in range(NUM_STREAMS):
            if self.last_shadow is not None and \
                    (shadow >> (CFG_W * s)) & mask != (self.last_shadow >> (CFG_W * s)) & mask:
                self.shadow_changes[s].append(self.cycle)
            if (armed ^ self.last_armed) >> s & 1:
                self.armed_changes[s].append((self.cycle, armed >> s & 1))
        self.last_shadow = shadow
        self.last_armed = armed

    def add_stream(self, source):
        self.streams[source.index] = source

    def write_cfg(self):
        value = 0
        for s in reversed(range(NUM_STREAMS)):
            cfg = self.streams[s].cfg() if s in self.streams else {"interp": 1, "decim": 1}
            value = (value << CFG_W) | pack_cfg(cfg)
        self.drive("stream_cfg_i", value)

    def set_run(self, stream, level):
        if level:
            self.run |= 1 << stream
        else:
            self.run &= ~(1 << stream)
        self.drive("run_i", self.run)

    async def step(self):
        """One cycle: sample outputs at the falling edge, then drive the next inputs."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.cycle = self.read("cycle_o")
        if self.max_cycles and self.cycle > self.max_cycles:
            raise AssertionError(f"watchdog: cycle {self.cycle} passed the budget {self.max_cycles}")
        self.frame = self.read("frame_o")
        self._capture()
        self._watch_switch()
        self._source()
        for probe in self.probes:
            probe()
        self.drive("frame_pulse_i", int(self.cycle in self.pulse_at))
        self.drive("pkt_in_reset_i", int(self.cycle in self.pkt_reset_cycles))

    async def run_until(self, cycle):
        while self.cycle < cycle:
            await self.step()
            if self.cycle in self.pulse_at:
                frame = (self.frame + 1) & 0xFFFF
                self.timing.add(frame, self.cycle)

    def _capture(self):
        dut = self.dut
        valid = self.read("duc_valid_o")
        events = self.read("event_o")
        if self.driven.get("pkt_in_reset_i") and valid:
            self.violations.append(f"strobe {valid:#x} at cycle {self.cycle} during packet reset")
        if valid:
            i_all = int(dut.duc_i_o.value)
            q_all = int(dut.duc_q_o.value)
            for s in range(NUM_STREAMS):
                if valid >> s & 1:
                    i_val = to_signed(i_all >> (SAMPLE_W * s), SAMPLE_W)
                    q_val = to_signed(q_all >> (SAMPLE_W * s), SAMPLE_W)
                    guard = bool(events >> (RADIO_EVENTS * s + EVENT_LAST_GUARD) & 1)
                    sat = bool(events >> (RADIO_EVENTS * s + EVENT_SATURATED) & 1)
                    self.strobes[s].append((self.cycle, i_val, q_val, guard, sat))
        if events:
            for s in range(NUM_STREAMS):
                for kind in range(RADIO_EVENTS):
                    if events >> (RADIO_EVENTS * s + kind) & 1:
                        self.events[s][kind].append(self.cycle)
                if events >> (RADIO_EVENTS * s + EVENT_SWITCH_TAKEN) & 1 and s in self.streams:
                    self.streams[s].taken += 1

    def _source(self):
        release = self.read("obuf_release_o")
        skip_req = self.read("skip_req_o")
        src_run = self.read("src_run_o")
        src_clear = self.read("src_clear_o")
        armed = self.read("switch_armed_o")
        skip_done = 0
        switched = 0
        candidates = []
        for s, src in self.streams.items():
            released = (release >> (RATIO_W * s)) & ((1 << RATIO_W) - 1)
            self.release_total[s] += released
            if src_clear >> s & 1:
                src.reset()
                continue
            src.outstanding -= released
            if src.outstanding < 0:
                self.violations.append(f"stream {s}: more released than granted at {self.cycle}")
            if not (src_run >> s & 1) or self.cycle < src.next_action:
                continue
            if not src.available(self.cycle, self.timing):
                continue
            block = src.current()
            if skip_req >> s & 1 and not block.tagged:
                skip_done |= 1 << s
                if src.switched(block, armed >> s & 1):
                    switched |= 1 << s
                src.notices.append((self.cycle, block.interp, src.block))
                src.skips.append((self.cycle, block.segment))
                src.block += 1
                src.skipped += 1
                src.next_action = self.cycle + block.decim
                continue
            if src.outstanding + block.interp <= OBUF_DEPTH:
                candidates.append(s)
        grant = None
        for offset in range(NUM_STREAMS):
            s = (self.round_robin + offset) % NUM_STREAMS
            if s in candidates:
                grant = s
                break
        if grant is not None:
            src = self.streams[grant]
            self.round_robin = (grant + 1) % NUM_STREAMS
            block = src.current()
            flag = src.switched(block, armed >> grant & 1)
            i_sums, q_sums = src.block_sums(block)
            word = pack_block(grant, block.interp, block.tagged, i_sums, q_sums, flag)
            self.pipe.append((self.cycle + self.src_latency, word))
            src.notices.append((self.cycle, block.interp, src.block))
            src.outstanding += block.interp
            src.block += 1
            src.granted += 1
            src.next_action = self.cycle + block.decim
            if flag:
                switched |= 1 << grant
        self.drive("skip_done_i", skip_done)
        self.drive("grant_notice_i", skip_done | (0 if grant is None else 1 << grant))
        self.drive("grant_switched_i", switched)
        if self.pipe and self.pipe[0][0] == self.cycle:
            self.drive("block_valid_i", 1)
            self.drive("block_i", self.pipe.pop(0)[1])
        else:
            self.drive("block_valid_i", 0)

    # Expected outputs

    def expected(self, stream, frames):
        """Strobe cycle -> (i, q, saturated, frame, k) for every frame of the list.

        Strobe k of frame f comes on pulse(f) + TA + D_ALIGN + ceil(k M cps / L) with the L, M
        and cps of frame f, and carries output n(f) + k + K, scaled by the gain of the block that
        computed it.
        """
        src = self.streams[stream]
        result = {}
        for frame in frames:
            pulse = self.timing.pulses[frame]
            start = pulse + src.ta + D_ALIGN
            stop = start + self.period
            following = self.timing.pulses.get(frame + 1)
            if following is not None:
                stop = min(stop, following + src.ta + D_ALIGN)
            interp, decim, cps = src.frame_ratio(frame)
            base = src.frame_base(frame) + src.delay_drop
            for k in range(src.frame_outputs(frame)):
                cycle = start + model.output_offset(k, interp, decim, cps)
                if cycle >= stop:
                    break
                gain = src.gain_at(base + k)
                i_val, i_sat = model.align(src.y_i[base + k], gain)
                q_val, q_sat = model.align(src.y_q[base + k], gain)
                result[cycle] = (i_val, q_val, i_sat or q_sat, frame, k)
        return result

    def inflight_model(self, stream, cycles):
        """Outputs granted to a stream in the grant latency before each cycle, as the credit counts
        them: every notice adds the L of its own block, and it lands GRANT_LATENCY cycles later."""
        notices = self.streams[stream].notices
        result = []
        low = high = 0
        total = 0
        for cycle in cycles:
            while high < len(notices) and notices[high][0] < cycle:
                total += notices[high][1]
                high += 1
            while low < high and notices[low][0] < cycle - GRANT_LATENCY:
                total -= notices[low][1]
                low += 1
            result.append(total)
        return result

    def check_stream(self, stream, frames, first_cycle, last_cycle, exact_after=None, log=None):
        """Compare strobes in [first_cycle, last_cycle] with the model.

        Strobe cycles must match exactly. A strobe flagged last guard must carry zeros, and after
        exact_after every strobe must carry its model value. Returns the number of guard zeros.
        """
        want = self.expected(stream, frames)
        seen = [t for t in self.strobes[stream] if first_cycle <= t[0] <= last_cycle]
        want_cycles = sorted(c for c in want if first_cycle <= c <= last_cycle)
        seen_cycles = [t[0] for t in seen]
        errors = []
        if seen_cycles != want_cycles:
            missing = sorted(set(want_cycles) - set(seen_cycles))[:5]
            extra = sorted(set(seen_cycles) - set(want_cycles))[:5]
            errors.append(f"stream {stream}: strobe cycles differ, missing {missing}, extra {extra},"
                          f" seen {len(seen_cycles)} want {len(want_cycles)}")
        guards = 0
        for cycle, i_val, q_val, guard, sat in seen:
            if cycle not in want:
                continue
            w_i, w_q, w_sat, frame, k = want[cycle]
            if guard:
                guards += 1
                if (i_val, q_val) != (0, 0):
                    errors.append(f"stream {stream}: guard strobe at {cycle} carries {i_val},{q_val}")
                if exact_after is not None and cycle > exact_after:
                    errors.append(f"stream {stream}: guard zero at {cycle} after {exact_after}")
                continue
            if (i_val, q_val) != (w_i, w_q):
                errors.append(f"stream {stream}: frame {frame} output {k} at {cycle} is"
                              f" {i_val},{q_val}, model {w_i},{w_q}")
            elif sat != w_sat:
                errors.append(f"stream {stream}: saturation flag at {cycle} is {sat}")
        if log is not None:
            for line in errors[:10]:
                log.error(line)
        assert not errors, f"{len(errors)} mismatches on stream {stream}, first: {errors[0]}"
        return guards
