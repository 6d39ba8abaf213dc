"""Playout unit tests with reorder and unpack modelled in the testbench."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from playout_model import (BODY, CHAIN, DECIDE_DISCARD, DECIDE_NONE, DECIDE_RELEASE, DECIDE_REQ,
                           DECIDE_RSP, DECIDE_ZERO, EPOCH, RUN_CMD, STREAM_CFG, SWITCH_CFG,
                           TIME_MASK, Message, ReorderModel, StreamTiming)

NUM_STREAMS = 8
RUN_DATA = 0
RUN_ZERO = 1
RATE_122M88, RATE_61M44, RATE_30M72 = 0, 1, 2
GATE_LAG_CYCLES = 16
WATCHDOG_CYCLES = 3000
# Decision time bounds of the interface specification (Playout, Decision time)
DECISION_GATE_BOUND = 64
DECISION_NEXT_BOUND = 56
# A response driven now shows at playout's outputs two packet cycles later,
# less than two radio cycles
DECISION_OUTPUT_DELAY = 2


class StreamPlan:
    """Configuration, message plan and model state of one stream."""

    def __init__(self, rng, timing, arm, packing, drop_rate, late_rate, sizes=None):
        self.timing = timing
        self.sizes = sizes or [12, 24, 96, 369, 600]
        self.packing = packing
        self.reorder = ReorderModel()
        self.cursor = (arm, 0)
        self.running = False
        self.stopping = False
        self.pending = []
        self.next_seq = 0
        self.rng = rng
        self.drop_rate = drop_rate
        self.late_rate = late_rate
        self.planned_frame = arm
        self.outstanding = 0
        self.outstanding_stopping = False
        self.window_busy = 0
        self.stop_started = None
        self.saw_none = False
        self.stopped_cycles = 0
        self.filled = 0
        self.last_decision = None
        self.frame_fill = {}
        self.flagged = []
        self.lost_frames = set()
        self.frame_start_ready = {}

    def plan_frame(self, cells):
        """Messages for the next frame: gaps, overlaps and late arrivals on the way."""
        frame = self.planned_frame
        self.planned_frame = (frame + 1) & 0xFFFF
        size = self.rng.choice(self.sizes)
        index = 0
        n_in = self.timing.n_in(frame)
        while index < n_in:
            count = min(size, n_in - index)
            if self.rng.random() < 0.1:
                count = max(1, count - self.rng.randrange(0, 5))
            start = index
            if self.rng.random() < 0.05 and index > 0:
                start = index - self.rng.randrange(1, min(index, 8) + 1)
            if self.rng.random() >= self.drop_rate and frame not in self.lost_frames:
                lead = self.rng.randrange(100, 3000)
                if self.rng.random() < self.late_rate:
                    lead = -self.rng.randrange(50, 1500)
                arrival = self.timing.gate(frame, start) - lead
                chain = cells.take()
                self.pending.append((arrival, Message(self.next_seq, frame, start, count,
                                                      self.packing, chain)))
                self.next_seq += 1
            index += count
        self.pending.sort(key=lambda item: item[0])


class CellIds:
    """Unique chains so that every return can be traced to one message."""

    def __init__(self, rng):
        self.rng = rng
        self.next_head = 1
        self.longest = 24

    def take(self):
        length = self.rng.randrange(1, self.longest + 1)
        head = self.next_head
        self.next_head = (self.next_head + 1) % 8192 or 1
        return {"head": head, "tail": (head + 1000) % 8192, "length": length}


class Bench:
    def __init__(self, dut, seed, period, ratio, start_time, start_frame):
        self.dut = dut
        self.rng = random.Random(seed * 7919 + int(cocotb.RANDOM_SEED))
        self.period = period
        self.ratio = ratio
        self.time = start_time
        self.time_exact = float(start_time)
        self.time_history = []
        self.epoch0 = start_time - 10
        self.frame0 = start_frame
        self.cells = CellIds(self.rng)
        self.plans = [None] * NUM_STREAMS
        self.enable = [0] * NUM_STREAMS
        self.enable_driven = [0] * NUM_STREAMS
        self.enable_seen = [0] * NUM_STREAMS
        self.cfg_words = [STREAM_CFG.pack(rate=0, gain=0x20000)] * NUM_STREAMS
        self.switch = [{"armed": 0, "frame": 0, "rate": 0} for _ in range(NUM_STREAMS)]
        self.switch_seen = [0] * NUM_STREAMS
        self.responses = []
        self.expected_cmds = []
        self.expected_zero = []
        self.expected_discard = []
        self.expected_returns = {}
        self.seen_data_counts = []
        self.unpack_queue = [[] for _ in range(NUM_STREAMS)]
        self.unpack_drop_delay = [0] * NUM_STREAMS
        self.unpack_rate = [0.3] * NUM_STREAMS
        self.radio_ack = [0] * NUM_STREAMS
        self.radio_delay = [0] * NUM_STREAMS
        self.cycle = 0
        self.dec_wait = 0
        self.last_progress = 0
        self.dec_ready_rate = 0.8
        self.ret_ready_rate = 0.7
        self.rsp_latency = None
        self.check_decision_time = False
        self.decision_checks = 0
        self.decides = 0
        self.releases = 0
        self.discards = 0
        self.zero_runs = 0
        self.stops = 0

    def check(self, condition, message):
        assert condition, f"cycle {self.cycle}: {message}"

    # Time base
    def frame_now(self):
        elapsed = self.time - self.epoch0
        return (self.frame0 + elapsed // self.period) & 0xFFFF, self.epoch0 + (
            elapsed // self.period) * self.period

    def timing(self, rate, late, ta):
        return StreamTiming(rate, late, ta, self.period, self.epoch0, self.frame0)

    # Stream control
    def enable_stream(self, stream, rate, late, ta, drop_rate=0.1, late_rate=0.05, arm_ahead=2,
                      sizes=None):
        frame, _ = self.frame_now()
        arm = (frame + arm_ahead) & 0xFFFF
        plan = StreamPlan(self.rng, self.timing(rate, late, ta), arm, self.rng.randrange(3),
                          drop_rate, late_rate, sizes)
        for _ in range(2):
            plan.plan_frame(self.cells)
        plan.last_decision = self.time
        self.plans[stream] = plan
        self.cfg_words[stream] = STREAM_CFG.pack(rate=rate, packing=plan.packing, late=late,
                                                 ta=ta, arm=arm, gain=0x20000)
        self.enable[stream] = 1

    def disable_stream(self, stream, window_busy):
        self.enable[stream] = 0
        plan = self.plans[stream]
        plan.window_busy = window_busy
        plan.stop_started = self.cycle
        self.stops += 1

    def arm_switch(self, stream, frame, rate):
        self.switch[stream] = {"armed": 1, "frame": frame & 0xFFFF, "rate": rate}
        self.plans[stream].timing.arm(frame, rate)

    def take_switch(self, stream):
        """CFG shows the pending rate from the cycle in which the arm falls, as the registers do."""
        switch = self.switch[stream]
        fields = STREAM_CFG.unpack(self.cfg_words[stream])
        fields["rate"] = switch["rate"]
        self.cfg_words[stream] = STREAM_CFG.pack(**fields)
        switch["armed"] = 0
        self.plans[stream].timing.take()

    def drive_static(self):
        cfg = 0
        for stream in reversed(range(NUM_STREAMS)):
            cfg = (cfg << STREAM_CFG.width) | self.cfg_words[stream]
        self.dut.stream_cfg_i.value = cfg
        self.dut.stream_enable_i.value = sum(bit << s for s, bit in enumerate(self.enable))
        switch_cfg = 0
        switch_frame = 0
        for stream in reversed(range(NUM_STREAMS)):
            switch = self.switch[stream]
            switch_cfg = (switch_cfg << SWITCH_CFG.width) | SWITCH_CFG.pack(
                rate=switch["rate"], interp=2, decim=1, coef_set=3, gain=0x18000)
            switch_frame = (switch_frame << 16) | switch["frame"]
        self.dut.switch_cfg_i.value = switch_cfg
        self.dut.switch_frame_i.value = switch_frame
        self.dut.switch_armed_i.value = sum(sw["armed"] << s for s, sw in enumerate(self.switch))
        # The arm passes a border register like the enables
        self.switch_seen = [(sw["armed"], sw["frame"]) for sw in self.switch]
        # Enables pass a border register before playout acts on them
        self.enable_seen = self.enable_driven
        self.enable_driven = list(self.enable)
        frame, epoch = self.frame_now()
        self.dut.epoch_i.value = EPOCH.pack(frame=frame, epoch=epoch & TIME_MASK,
                                            period=self.period)
        self.dut.time_now_i.value = self.time & TIME_MASK

    # One cycle, sampled and driven at the falling edge
    def step(self):
        dut = self.dut
        dec_valid = int(dut.dec_valid_o.value)
        dec_word = int(dut.dec_o.value)
        cmd_valid = int(dut.cmd_valid_o.value)
        ret_valid = int(dut.ret_valid_o.value)
        radio_run = int(dut.radio_run_o.value)
        drop = int(dut.unpack_drop_o.value)
        stopped = int(dut.stream_stopped_o.value)
        active = int(dut.stream_active_o.value)
        self.check_stream_state(radio_run, drop, stopped, active)

        # Arrivals into the reorder model
        for plan in self.plans:
            if plan is None or not plan.running:
                continue
            while plan.pending and plan.pending[0][0] <= self.time:
                plan.reorder.insert(plan.pending.pop(0)[1])
            if len(plan.pending) < 4 and not plan.stopping:
                plan.plan_frame(self.cells)

        # Decide request
        dec_ready = 1 if self.rng.random() < self.dec_ready_rate else 0
        self.dut.dec_ready_i.value = dec_ready
        if dec_valid:
            self.dec_wait += 1
        if dec_valid and dec_ready:
            self.accept_decide(DECIDE_REQ.unpack(dec_word))
            self.dec_wait = 0

        # Decide response, in order after a random latency
        rsp_valid = 0
        if self.responses and self.responses[0][0] <= self.cycle:
            _, stream, word = self.responses.pop(0)
            rsp_valid = 1
            self.dut.dec_rsp_i.value = word
            self.apply_response(stream, DECIDE_RSP.unpack(word))
        self.dut.dec_rsp_valid_i.value = rsp_valid

        # Run commands into the unpack model
        room = 0
        for stream in range(NUM_STREAMS):
            if len(self.unpack_queue[stream]) < 2:
                room |= 1 << stream
        self.dut.cmd_room_i.value = room
        if cmd_valid:
            self.observe_command(int(dut.cmd_stream_o.value), RUN_CMD.unpack(int(dut.cmd_o.value)))
        if int(dut.zero_valid_o.value):
            self.check(self.expected_zero, "unexpected zero event")
            stream, count = self.expected_zero.pop(0)
            self.check((int(dut.zero_stream_o.value), int(dut.zero_count_o.value)) == (stream, count),
                       f"zero event {int(dut.zero_stream_o.value)}/{int(dut.zero_count_o.value)}, "
                       f"expected {stream}/{count}")
        if int(dut.discard_valid_o.value):
            self.check(self.expected_discard, "unexpected discard event")
            stream = self.expected_discard.pop(0)
            self.check(int(dut.discard_stream_o.value) == stream, "discard stream")

        # Chain returns
        ret_ready = 1 if self.rng.random() < self.ret_ready_rate else 0
        self.dut.ret_ready_i.value = ret_ready
        if ret_valid and ret_ready:
            chain = CHAIN.unpack(int(dut.ret_chain_o.value))
            key = chain["head"]
            self.check(self.expected_returns.get(key) == chain,
                       f"chain {chain} returned but not expected")
            del self.expected_returns[key]

        # Unpack model drains its queue and drops while asked
        idle = 0
        for stream in range(NUM_STREAMS):
            queue = self.unpack_queue[stream]
            if drop >> stream & 1:
                if self.unpack_drop_delay[stream] > 0:
                    self.unpack_drop_delay[stream] -= 1
                else:
                    queue.clear()
            else:
                self.unpack_drop_delay[stream] = self.rng.randrange(0, 20)
                if queue and self.rng.random() < self.unpack_rate[stream]:
                    queue.pop(0)
            if not queue and not (drop >> stream & 1 and self.unpack_drop_delay[stream]):
                idle |= 1 << stream
        self.dut.unpack_idle_i.value = idle

        # Radio side acknowledge follows radio_run late
        ack = 0
        for stream in range(NUM_STREAMS):
            want = radio_run >> stream & 1
            if want != self.radio_ack[stream]:
                if self.radio_delay[stream] == 0:
                    self.radio_delay[stream] = self.rng.randrange(3, 40)
                self.radio_delay[stream] -= 1
                if self.radio_delay[stream] == 0:
                    self.radio_ack[stream] = want
            ack |= self.radio_ack[stream] << stream
        self.dut.radio_run_ack_i.value = ack

        # Window busy during a stop
        busy = 0
        for stream, plan in enumerate(self.plans):
            if plan is not None and plan.window_busy > 0:
                busy |= 1 << stream
                plan.window_busy -= 1
        self.dut.window_busy_i.value = busy

        # Time moves on
        self.cycle += 1
        self.time_history.append(self.time)
        if len(self.time_history) > 4096:
            self.time_history = self.time_history[-2048:]
        self.time_exact += self.ratio
        self.time = int(self.time_exact)
        self.drive_static()

    def accept_decide(self, request):
        stream = request["stream"]
        plan = self.plans[stream]
        self.check(plan is not None, f"decide for idle stream {stream}")
        self.check(plan.outstanding == 0, f"second decide in flight for stream {stream}")
        plan.outstanding = 1
        self.decides += 1
        stopping = request["stopping"]
        if stopping:
            self.check(plan.stopping, f"stopping decide for running stream {stream}")
            self.check(plan.window_busy == 0, f"stopping decide while window busy on {stream}")
            plan.outstanding_stopping = True
        else:
            self.check(not plan.outstanding_stopping and not plan.saw_none,
                       f"ordinary decide after stopping began on {stream}")
            self.check((request["frame"], request["index"]) == plan.cursor,
                       f"stream {stream} decide at {(request['frame'], request['index'])}, "
                       f"cursor {plan.cursor}")
            frame, index = plan.cursor
            ready = request["ready_count"]
            now_max = self.time
            lag = GATE_LAG_CYCLES + self.dec_wait
            history = self.time_history
            now_min = history[max(0, len(history) - lag)] if history else self.time
            if index == 0:
                plan.frame_start_ready.setdefault(frame, ready)
            upper = plan.timing.ready_count(frame, index, now_max)
            lower = plan.timing.ready_count(frame, index, now_min)
            self.check(1 <= ready <= upper,
                       f"stream {stream} ready_count {ready} above the gate's {upper}")
            if plan.running:
                self.check(ready >= lower,
                           f"stream {stream} ready_count {ready} below {lower} seen {lag} cycles ago")
        outcome, zero_count, message = plan.reorder.decide(request["frame"], request["index"],
                                                           request["ready_count"], stopping)
        body = message.body() if message is not None else 0
        word = DECIDE_RSP.pack(stream=stream, outcome=outcome, zero_count=zero_count, body=body,
                               empty=int(not plan.reorder.messages))
        latency = self.rsp_latency if self.rsp_latency is not None else self.rng.randrange(2, 12)
        due = max(self.cycle + latency, self.responses[-1][0] if self.responses else 0)
        self.responses.append((due, stream, word))

    def apply_response(self, stream, response):
        """Expected playout outputs from one response, as the contract gives them."""
        plan = self.plans[stream]
        plan.outstanding = 0
        # Playout judges the response against the enable registered a cycle ago
        running = plan.running and self.enable_driven[stream]
        outcome = response["outcome"]
        body = BODY.unpack(response["body"])
        frame, index = plan.cursor
        sof = int(index == 0)
        armed, switch_frame = self.switch_seen[stream]
        flag = int(sof and armed and frame == switch_frame)
        advance = 0
        if self.check_decision_time and running and outcome != DECIDE_NONE:
            self.check_decision(stream, plan.timing.gate(frame, index))
        if outcome == DECIDE_RELEASE and running:
            self.expected_cmds.append((stream, RUN_DATA, sof, flag, body["count"], body["packing"],
                                       body["chain"]))
            advance = body["count"]
            self.releases += 1
        elif outcome == DECIDE_ZERO and running:
            self.expected_cmds.append((stream, RUN_ZERO, sof, flag, response["zero_count"] & 0xFFF,
                                       0, 0))
            self.expected_zero.append((stream, response["zero_count"]))
            advance = response["zero_count"]
            self.zero_runs += 1
        elif outcome == DECIDE_DISCARD or (outcome == DECIDE_RELEASE and not running):
            self.expected_discard.append(stream)
            chain = CHAIN.unpack(body["chain"])
            self.expected_returns[chain["head"]] = chain
            self.discards += 1
        elif outcome == DECIDE_NONE:
            plan.saw_none = True
        if outcome == DECIDE_NONE or outcome == DECIDE_DISCARD:
            plan.outstanding_stopping = False
        if advance:
            if flag:
                plan.flagged.append((frame, outcome))
            index += advance
            n_in = plan.timing.n_in(frame)
            self.check(index <= n_in, f"stream {stream} run past the frame end")
            plan.filled += advance
            plan.frame_fill[frame] = plan.frame_fill.get(frame, 0) + advance
            if index == n_in:
                frame, index = (frame + 1) & 0xFFFF, 0
            plan.cursor = (frame, index)
        self.last_progress = self.cycle

    def check_decision(self, stream, gate):
        """A stream that nothing holds back decides within the specification's bound."""
        plan = self.plans[stream]
        decided = self.time + DECISION_OUTPUT_DELAY
        self.check(decided >= gate, f"stream {stream} decided at {decided}, before its gate {gate}")
        bound = max(gate + DECISION_GATE_BOUND, plan.last_decision + DECISION_NEXT_BOUND)
        self.check(decided <= bound, f"stream {stream} decided at {decided}, gate {gate}, "
                   f"previous decision {plan.last_decision}")
        plan.last_decision = decided
        self.decision_checks += 1

    def observe_command(self, stream, command):
        self.check(self.expected_cmds, f"unexpected run command for stream {stream}")
        expected = self.expected_cmds.pop(0)
        got = (stream, command["kind"], command["sof"], command["switch"], command["count"],
               command["packing"] if command["kind"] == RUN_DATA else 0,
               command["chain"] if command["kind"] == RUN_DATA else 0)
        self.check(got == expected, f"run command {got}, expected {expected}")
        if command["kind"] == RUN_DATA:
            self.seen_data_counts.append(command)
        self.check(len(self.unpack_queue[stream]) < 2, f"push into full unpack queue {stream}")
        self.unpack_queue[stream].append(command)

    def check_stream_state(self, radio_run, drop, stopped, active):
        for stream, plan in enumerate(self.plans):
            is_stopped = stopped >> stream & 1
            if plan is None:
                self.check(is_stopped, f"stream {stream} not stopped")
                continue
            if plan.running and not self.enable_seen[stream]:
                plan.running = False
                plan.stopping = True
            elif (not plan.running and not plan.stopping and self.enable_seen[stream] and
                  not is_stopped):
                plan.running = True
            self.check((active >> stream & 1) == int(plan.running),
                       f"stream {stream} active flag")
            if plan.stopping:
                self.check(drop >> stream & 1 or is_stopped, f"stream {stream} drop released early")
                self.check(radio_run >> stream & 1 == 0, f"stream {stream} radio_run held in the stop")
                if is_stopped:
                    self.check(plan.saw_none and self.radio_ack[stream] == 0 and
                               not self.unpack_queue[stream] and not plan.reorder.messages,
                               f"stream {stream} stopped early")
                    self.check(not drop >> stream & 1, f"stream {stream} drop held when stopped")
                    plan.stopping = False
                    plan.stopped_cycles = self.cycle - plan.stop_started
            elif plan.running:
                self.check(radio_run >> stream & 1 and not drop >> stream & 1 and not is_stopped,
                           f"running stream {stream} outputs")

    def coverage_lag(self, stream):
        """Positions whose gate passed long ago but the cursor has not reached."""
        plan = self.plans[stream]
        if len(self.time_history) < 200:
            return 0
        frame, index = plan.cursor
        return plan.timing.ready_count(frame, index, self.time_history[-200])


async def start(dut, seed, period=8192, ratio=1.0, start_time=100_000, start_frame=100,
                clock=True):
    bench = Bench(dut, seed, period, ratio, start_time, start_frame)
    if clock:
        cocotb.start_soon(Clock(dut.clk_i, 1666, unit="ps").start())
    dut.rst_ni.value = 0
    for name in ("dec_ready_i", "dec_rsp_valid_i", "cmd_room_i", "ret_ready_i", "unpack_idle_i",
                 "window_busy_i", "radio_run_ack_i", "dec_rsp_i"):
        getattr(dut, name).value = 0
    bench.drive_static()
    for _ in range(5):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await FallingEdge(dut.clk_i)
    return bench


async def run_cycles(bench, cycles):
    for _ in range(cycles):
        await FallingEdge(bench.dut.clk_i)
        bench.step()
        waiting = any(p is not None and (p.stopping or (
            p.running and p.timing.ready_count(*p.cursor, bench.time) > 0)) for p in bench.plans)
        if not waiting:
            bench.last_progress = bench.cycle
        bench.check(bench.cycle - bench.last_progress < WATCHDOG_CYCLES,
                    "watchdog: work waits but no decide response came")


async def run_until(bench, condition, limit, what):
    for _ in range(limit):
        if condition():
            return
        await run_cycles(bench, 1)
    bench.check(condition(), f"{what} not reached in {limit} cycles")


def check_no_lag(bench):
    for stream, plan in enumerate(bench.plans):
        if plan is not None and plan.running and bench.unpack_rate[stream] >= 0.3:
            lag = bench.coverage_lag(stream)
            bench.check(lag == 0, f"stream {stream} cursor lags the gate by {lag} positions")


async def drain(bench, cycles=400):
    bench.dec_ready_rate = 1.0
    bench.ret_ready_rate = 1.0
    await run_cycles(bench, cycles)
    # Hold decides back so that every answered one has left playout
    bench.dec_ready_rate = 0.0
    await run_cycles(bench, 60)
    bench.check(not bench.expected_cmds, f"missing run commands {bench.expected_cmds[:3]}")
    bench.check(not bench.expected_zero, "missing zero events")
    bench.check(not bench.expected_discard, "missing discard events")


@cocotb.test()
async def single_stream_gate(dut):
    """One stream at each rate: cursor, gate and ready count against the model."""
    for rate in range(3):
        bench = await start(dut, 10 + rate, period=2048, clock=rate == 0)
        bench.enable_stream(rate, rate, late=4000, ta=300, drop_rate=0.2, late_rate=0.1)
        await run_cycles(bench, 9000)
        check_no_lag(bench)
        await drain(bench)
        plan = bench.plans[rate]
        dut._log.info("rate %d: %d decides, %d releases, %d zero runs, %d discards, %d filled",
                      rate, bench.decides, bench.releases, bench.zero_runs, bench.discards,
                      plan.filled)
        bench.check(bench.releases > 5 and bench.zero_runs > 5
                    and plan.filled > plan.timing.n_in(plan.cursor[0]),
                    "too little traffic to mean anything")


@cocotb.test()
async def wide_counts_long_chains(dut):
    """Messages of 4,096 to 8,191 samples on chains of up to 543 cells, in frames of 8,192."""
    bench = await start(dut, 30, period=32768)
    bench.cells.longest = 543
    bench.enable_stream(2, 0, late=4000, ta=300, drop_rate=0.2, late_rate=0.1,
                        sizes=[8191, 6000, 4096])
    bench.enable_stream(5, 0, late=4000, ta=300, drop_rate=0.2, late_rate=0.1,
                        sizes=[8191, 4097])
    await run_cycles(bench, 140000)
    check_no_lag(bench)
    await drain(bench)
    counts = [command["count"] for command in bench.seen_data_counts]
    lengths = [CHAIN.unpack(command["chain"])["length"] for command in bench.seen_data_counts]
    dut._log.info("decides %d releases %d zero runs %d discards %d, released counts %s",
                  bench.decides, bench.releases, bench.zero_runs, bench.discards, counts)
    bench.check(any(count > 4095 for count in counts), "no release above 4,095 samples")
    bench.check(any(length > 31 for length in lengths), "no release of a chain over 31 cells")


@cocotb.test()
async def eight_streams_random(dut):
    """Eight streams of mixed rates, limits and advances with backpressure everywhere."""
    bench = await start(dut, 21, period=2048)
    for stream in range(NUM_STREAMS):
        bench.enable_stream(stream, bench.rng.randrange(3), late=bench.rng.randrange(2048, 9000),
                            ta=bench.rng.randrange(0, 1900), arm_ahead=bench.rng.randrange(2, 4))
    for stream in range(0, NUM_STREAMS, 3):
        bench.unpack_rate[stream] = 0.01
    await run_cycles(bench, 15000)
    check_no_lag(bench)
    await drain(bench)
    filled = [plan.filled for plan in bench.plans]
    dut._log.info("decides %d releases %d zero runs %d discards %d filled %s", bench.decides,
                  bench.releases, bench.zero_runs, bench.discards, filled)
    bench.check(min(filled) > 0 and bench.discards > 0, "every stream must play")


@cocotb.test()
async def decision_time(dut):
    """Eight streams that unpack, reorder and the cell manager never hold back, at the real clock ratio."""
    bench = await start(dut, 66, period=4096, ratio=491.52 / 600)
    bench.dec_ready_rate = 1.0
    bench.ret_ready_rate = 1.0
    bench.rsp_latency = 7
    bench.check_decision_time = True
    for stream in range(NUM_STREAMS):
        bench.unpack_rate[stream] = 1.0
        bench.enable_stream(stream, bench.rng.randrange(3), late=bench.rng.randrange(2048, 6000),
                            ta=bench.rng.randrange(0, 3000))
    await run_cycles(bench, 30000)
    check_no_lag(bench)
    dut._log.info("%d decisions checked against the bound, %d releases, %d zero runs, %d discards",
                  bench.decision_checks, bench.releases, bench.zero_runs, bench.discards)
    bench.check(bench.decision_checks > 1000 and bench.releases > 100 and bench.zero_runs > 100,
                "too few decisions to mean anything")
    await drain(bench)


@cocotb.test()
async def wraps(dut):
    """Frame number and 40-bit time both wrap while streams run."""
    start_time = (1 << 40) - 8_000
    bench = await start(dut, 33, period=2048, start_time=start_time, start_frame=0xFFFD)
    for stream in range(4):
        bench.enable_stream(stream, stream % 3, late=3000 + 500 * stream, ta=100 * stream)
    await run_cycles(bench, 16000)
    check_no_lag(bench)
    await drain(bench)
    bench.check(bench.time > (1 << 40) and bench.frame_now()[0] < 100, "no wrap happened")
    bench.check(all(bench.plans[s].filled > 0 for s in range(4)), "streams must play")


@cocotb.test()
async def stop_sequence(dut):
    """Stops with window busy, stored messages and decides in flight, then re-enables."""
    bench = await start(dut, 44, period=4096, ratio=2.0)
    for stream in range(NUM_STREAMS):
        bench.enable_stream(stream, bench.rng.randrange(3), late=bench.rng.randrange(2048, 6000),
                            ta=bench.rng.randrange(0, 3000))
    # Slow unpack queues are often full when the stop begins
    for stream in (1, 4, 6):
        bench.unpack_rate[stream] = 0.02
    await run_cycles(bench, 4000)
    for round_number in range(3):
        victims = bench.rng.sample(range(NUM_STREAMS), 3)
        for stream in victims:
            bench.disable_stream(stream, window_busy=bench.rng.randrange(0, 60))
            await run_cycles(bench, bench.rng.randrange(0, 5))
        await run_cycles(bench, 1500)
        for stream in victims:
            plan = bench.plans[stream]
            bench.check(not plan.stopping, f"stream {stream} never stopped")
            dut._log.info("round %d stream %d stopped after %d cycles", round_number, stream,
                          plan.stopped_cycles)
            bench.enable_stream(stream, bench.rng.randrange(3),
                                late=bench.rng.randrange(2048, 6000),
                                ta=bench.rng.randrange(0, 3000))
        await run_cycles(bench, 2500)
    for stream in range(NUM_STREAMS):
        bench.disable_stream(stream, window_busy=bench.rng.randrange(0, 30))
    await drain(bench, 1500)
    bench.check(all(not plan.stopping for plan in bench.plans), "stop did not finish")
    bench.check(not bench.expected_returns, f"chains never returned: {list(bench.expected_returns)[:5]}")
    stopped = int(dut.stream_stopped_o.value)
    bench.check(stopped == 0xFF, f"stopped flags {stopped:#x}")
    dut._log.info("stops %d discards %d", bench.stops, bench.discards)


@cocotb.test()
async def arbitration_order(dut):
    """Decides held back on all eight streams leave in ascending order from the last one served."""
    bench = await start(dut, 55, period=2048)
    for stream in range(NUM_STREAMS):
        bench.enable_stream(stream, 0, late=4000, ta=300, arm_ahead=2)
    await run_cycles(bench, 6000)

    # A held decide passed its gate up to the whole hold ago, so the ready
    # count check gets that much more lag until the burst is over
    served = []
    sweeps = []
    hold_start = [None]
    accept = bench.accept_decide

    def record(request):
        served.append(request["stream"])
        if hold_start[0] is not None:
            bench.dec_wait = max(bench.dec_wait, bench.cycle - hold_start[0])
        accept(request)

    bench.accept_decide = record
    for _ in range(6):
        bench.dec_ready_rate = 0.0
        hold_start[0] = bench.cycle
        await run_cycles(bench, 300)
        served.clear()
        bench.dec_ready_rate = 1.0
        # Eight held decides leave at most one every two cycles
        await run_cycles(bench, 20)

        # A stream that starts waiting late is served on the next round, so
        # the sweep ends where the order wraps past the first one served
        bench.check(len(set(served)) >= 4, f"only {served} waited during the hold")
        sweep = served[:1]
        for stream in served[1:]:
            if (stream - served[0]) % NUM_STREAMS <= (sweep[-1] - served[0]) % NUM_STREAMS:
                break
            sweep.append(stream)
        bench.check(len(sweep) >= 3, f"decide order {served} does not ascend")
        sweeps.append(sweep)
        hold_start[0] = None
        bench.dec_ready_rate = 0.8
        await run_cycles(bench, bench.rng.randrange(200, 600))
    dut._log.info("sweeps %s", sweeps)
    await drain(bench)


def frame_after(bench, stream, frame):
    """The model's cursor of a stream has passed sample 0 of a frame."""
    cursor_frame, index = bench.plans[stream].cursor
    distance = (cursor_frame - frame) % 65536
    return distance < 32768 and (distance > 0 or index > 0)


@cocotb.test()
async def switch_fills_frame_s(dut):
    """A switch from 30.72 to 122.88 Msps: frame S has the new length and gates, and the message at
    sample 0 of S carries the flag. Stream 5 switches the same way while held back, so its cursor
    enters S with many gates passed. A stream with the same S but no arm keeps its rate and no flag."""
    bench = await start(dut, 81, period=2048)
    for stream in (0, 3, 5):
        bench.enable_stream(stream, RATE_30M72, late=4000, ta=300, drop_rate=0.0, late_rate=0.0)
    switch = (bench.plans[0].cursor[0] + 3) & 0xFFFF
    bench.arm_switch(0, switch, RATE_122M88)
    bench.arm_switch(5, switch, RATE_122M88)
    bench.switch[3] = {"armed": 0, "frame": switch, "rate": RATE_122M88}

    # Unpack stops taking runs of stream 5 until most of frame S has passed its gates
    await run_until(bench, lambda: frame_after(bench, 5, switch - 1), 30_000, "frame S - 1")
    bench.unpack_rate[5] = 0.0
    held = bench.plans[5].timing
    await run_until(bench, lambda: bench.time > held.gate(switch, 400), 30_000, "gate of S, 400")
    bench.unpack_rate[5] = 1.0

    # The radio side can take the switch long after the cursor has left frame S
    await run_until(bench, lambda: frame_after(bench, 0, switch + 1), 30_000, "frame S + 1")
    bench.take_switch(0)
    await run_until(bench, lambda: all(frame_after(bench, s, switch + 2) for s in (0, 3, 5)),
                    30_000, "frame S + 2")
    bench.take_switch(5)
    await run_cycles(bench, 200)
    check_no_lag(bench)
    await drain(bench)
    for stream in (0, 5):
        plan = bench.plans[stream]
        fills = [plan.frame_fill.get((switch + k) & 0xFFFF) for k in (-1, 0, 1)]
        dut._log.info("stream %d frames S - 1 to S + 1 filled with %s, flagged runs %s", stream,
                      fills, plan.flagged)
        bench.check(fills == [128, 512, 512], f"stream {stream} frames S - 1 to S + 1 filled with {fills}")
        bench.check(plan.flagged == [(switch, DECIDE_RELEASE)], f"stream {stream} flagged {plan.flagged}")
    start_ready = bench.plans[5].frame_start_ready.get(switch)
    dut._log.info("stream 5 asked for %s positions at sample 0 of frame S", start_ready)
    bench.check(start_ready is not None and start_ready > 128,
                f"stream 5 was not held back into frame S (ready count {start_ready})")
    kept = bench.plans[3]
    bench.check(kept.frame_fill.get(switch) == 128, "the unarmed stream changed its frame length")
    bench.check(not kept.flagged, f"unarmed stream flagged {kept.flagged}")


@cocotb.test()
async def switch_flag_on_zero_run(dut):
    """Every message of frame S lost: the zero run at sample 0 of S carries the flag, and the frame is
    zero-filled at the new length. A switch of a 61.44 Msps stream to 30.72 Msps runs beside it."""
    bench = await start(dut, 82, period=4096)
    bench.enable_stream(1, RATE_122M88, late=3000, ta=100, drop_rate=0.0, late_rate=0.0)
    bench.enable_stream(6, RATE_61M44, late=5000, ta=900, drop_rate=0.1, late_rate=0.05)
    switch = (bench.plans[1].cursor[0] + 4) & 0xFFFF
    bench.plans[1].lost_frames.add(switch)
    bench.arm_switch(1, switch, RATE_61M44)
    bench.arm_switch(6, (switch + 1) & 0xFFFF, RATE_30M72)
    await run_until(bench, lambda: frame_after(bench, 1, switch + 1), 40_000, "frame S + 1")
    bench.take_switch(1)
    await run_until(bench, lambda: frame_after(bench, 6, switch + 1), 40_000, "frame S of stream 6")
    await run_cycles(bench, 100)
    bench.take_switch(6)
    await run_until(bench, lambda: frame_after(bench, 1, switch + 2), 40_000, "frame S + 2")
    check_no_lag(bench)
    await drain(bench)
    lost, other = bench.plans[1], bench.plans[6]
    fills = [lost.frame_fill.get((switch + k) & 0xFFFF) for k in (-1, 0, 1)]
    dut._log.info("stream 1 frames S - 1 to S + 1 filled with %s, flagged runs %s, stream 6 %s",
                  fills, lost.flagged, other.flagged)
    bench.check(fills == [1024, 512, 512], f"frames S - 1 to S + 1 filled with {fills}")
    bench.check(lost.flagged == [(switch, DECIDE_ZERO)], f"flagged runs {lost.flagged}")
    bench.check(len(other.flagged) == 1 and other.flagged[0][0] == (switch + 1) & 0xFFFF,
                f"stream 6 flagged runs {other.flagged}")
    bench.check(other.frame_fill.get((switch + 1) & 0xFFFF) == 256, "stream 6 frame S length")
