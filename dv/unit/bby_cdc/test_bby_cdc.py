"""Crossing unit tests: FIFOs, time, epoch, updates, events, run and arm levels, resets, flush."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

NUM_STREAMS = 8
FIFO_WORDS = 16
FREE_W = 5
LANES = 4
SAMPLE_W = 16
# Start of frame and switch flag per lane above the I and Q samples
SWITCH_LSB = 2 * LANES * SAMPLE_W
SOF_LSB = SWITCH_LSB + LANES
WORD_W = SOF_LSB + LANES
WORD_MASK = (1 << WORD_W) - 1
TIME_W = 40
PERIOD_RESET = 4_915_200
RADIO_EVENTS = 5
SWITCH_TAKEN_BIT = 4
EVENT_BITS = NUM_STREAMS * RADIO_EVENTS
# Packet cycles the arm level stays low before it may rise again
ARM_LOW_MIN = 8
LAG_MIN = 1
LAG_MAX = 8


def resolved(value):
    """Integer of a vector whose unused parts may be unknown (storage is not reset)."""
    text = str(value)
    return int("".join(c if c in "01" else "0" for c in text), 2)


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class CdcBench:
    """Two free-running clocks with a writer on the packet side and a reader on the radio side."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.pkt_period = self.rng.randrange(1640, 1700, 2)
        self.radio_period = self.rng.randrange(2010, 2060, 2)
        self.written = {s: [] for s in range(NUM_STREAMS)}
        self.read = {s: [] for s in range(NUM_STREAMS)}
        self.seq = {s: 0 for s in range(NUM_STREAMS)}
        self.write_rate = 0.0
        self.read_rate = 0.0
        self.streams = list(range(NUM_STREAMS))
        self.flush = 0
        self.radio_edges = []
        self.pkt_cycles = 0
        self.radio_cycles = 0
        self.lags = []
        self.errors = []
        self.event_rate = 0.0
        self.events_sent = [0] * EVENT_BITS
        self.events_seen = [0] * EVENT_BITS
        self.pulse_every = 0
        self.pulses = []
        self.epochs_seen = []
        self.period_valid_seen = []
        self.time_check = True
        self.time_resume = 0
        self.stop = False
        self.watchdog = 0
        self.pkt_first_free = []
        self.access_after_reset = False
        self.flag_words = False

    async def start(self):
        dut = self.dut
        for name in ("fifo_wr_valid_i", "fifo_wr_stream_i", "fifo_wr_word_i", "fifo_rd_ready_i",
                     "fifo_flush_i", "run_pkt_i", "run_ack_radio_i", "frame_pulse_i", "tod_sec_i",
                     "tod_nsec_i", "period_update_i", "frame_load_value_i",
                     "frame_load_update_i", "radio_event_i", "switch_arm_pkt_i"):
            getattr(dut, name).value = 0
        dut.period_value_i.value = PERIOD_RESET
        dut.rst_pkt_ni.value = 0
        dut.rst_radio_ni.value = 0
        Clock(dut.clk_radio_i, self.radio_period, unit="ps").start()
        await Timer(self.rng.randint(1, self.pkt_period), unit="ps")
        Clock(dut.clk_pkt_i, self.pkt_period, unit="ps").start()
        for _ in range(4):
            await RisingEdge(dut.clk_radio_i)
        dut.rst_radio_ni.value = 1
        await Timer(self.rng.randint(1, 3000), unit="ps")
        dut.rst_pkt_ni.value = 1
        cocotb.start_soon(self.pkt_side())
        cocotb.start_soon(self.radio_side())
        cocotb.start_soon(self.radio_edge_log())
        await self.pkt_wait(40)

    async def pkt_wait(self, cycles):
        end = self.pkt_cycles + cycles
        while self.pkt_cycles < end:
            await FallingEdge(self.dut.clk_pkt_i)
            if self.watchdog and self.pkt_cycles > self.watchdog:
                raise AssertionError(f"watchdog: {self.pkt_cycles} packet cycles")

    async def radio_edge_log(self):
        """Radio count right after every rising edge, for the lag check."""
        dut = self.dut
        while not self.stop:
            await RisingEdge(dut.clk_radio_i)
            await Timer(1, unit="ps")
            self.radio_edges.append((cocotb.utils.get_sim_time("ps"), int(dut.radio_cycle_o.value),
                                     int(dut.rst_radio_ni.value)))
            if len(self.radio_edges) > 64:
                del self.radio_edges[:32]

    async def pkt_side(self):
        dut = self.dut
        while not self.stop:
            await FallingEdge(dut.clk_pkt_i)
            self.pkt_cycles += 1
            free = int(dut.fifo_free_o.value)
            blocked = int(dut.radio_in_reset_o.value)
            events = int(dut.radio_event_o.value)
            if events:
                for bit in range(EVENT_BITS):
                    self.events_seen[bit] += events >> bit & 1
            self.check_time()
            epoch = int(dut.epoch_o.value)
            if not self.epochs_seen or self.epochs_seen[-1][0] != epoch:
                self.epochs_seen.append((epoch, int(dut.tod_sec_o.value),
                                         int(dut.tod_nsec_o.value), self.pkt_cycles))
            if self.access_after_reset and any(field(free, s, FREE_W) for s in range(NUM_STREAMS)):
                self.pkt_first_free.append(self.pkt_cycles)
                self.access_after_reset = False
                choice = [s for s in range(NUM_STREAMS) if field(free, s, FREE_W)][0]
                self.write(choice)
                continue
            choices = [s for s in self.streams if field(free, s, FREE_W) > 0]
            for s in range(NUM_STREAMS):
                if field(free, s, FREE_W) > FIFO_WORDS:
                    self.errors.append(f"free count {field(free, s, FREE_W)} above the depth")
            if choices and self.rng.random() < self.write_rate and not blocked:
                self.write(self.rng.choice(choices))
            else:
                dut.fifo_wr_valid_i.value = 0

    def write(self, stream):
        dut = self.dut
        self.seq[stream] += 1
        word = (self.rng.getrandbits(WORD_W) & ~0xFFFFFFFF) | (stream << 24) | self.seq[stream]
        if self.flag_words:
            lanes = flag_lanes(self.seq[stream])
            word = (word & ~(0xFF << SWITCH_LSB)) | (lanes << SWITCH_LSB) | (lanes << SOF_LSB)
        dut.fifo_wr_valid_i.value = 1
        dut.fifo_wr_stream_i.value = stream
        dut.fifo_wr_word_i.value = word
        self.written[stream].append((self.seq[stream], word, self.pkt_cycles))

    def check_time(self):
        if not self.time_check or not self.radio_edges:
            return
        # The time view holds while blocked and takes a few cycles to resume after
        if int(self.dut.u_cdc.pkt_block.value) or not int(self.dut.rst_radio_ni.value):
            self.time_resume = self.pkt_cycles + 4
            return
        if self.pkt_cycles < self.time_resume:
            return
        now = cocotb.utils.get_sim_time("ps")
        current = [count for t, count, rst in self.radio_edges if t <= now and rst]
        if len(current) < 20:
            return
        seen = int(self.dut.time_now_o.value)
        lag = current[-1] - seen
        self.lags.append(lag)
        if not LAG_MIN <= lag <= LAG_MAX:
            self.errors.append(f"time lag {lag} at {now} ps (radio {current[-1]}, seen {seen})")

    async def radio_side(self):
        dut = self.dut
        tod_sec = self.rng.getrandbits(48)
        while not self.stop:
            await FallingEdge(dut.clk_radio_i)
            self.radio_cycles += 1
            valid = int(dut.fifo_rd_valid_o.value)
            words = resolved(dut.fifo_rd_word_o.value) if valid else 0
            flushing = self.flush
            ready = 0
            if not flushing:
                for s in range(NUM_STREAMS):
                    if valid >> s & 1 and self.rng.random() < self.read_rate:
                        ready |= 1 << s
                        word = field(words, s, WORD_W)
                        self.read[s].append((word & 0xFFFFFF, word))
            dut.fifo_rd_ready_i.value = ready
            dut.fifo_flush_i.value = self.flush
            pulse = bool(self.pulse_every) and self.radio_cycles % self.pulse_every == 0
            dut.frame_pulse_i.value = int(pulse)
            if pulse:
                tod_sec += 1
                nsec = self.rng.getrandbits(30)
                dut.tod_sec_i.value = tod_sec & ((1 << 48) - 1)
                dut.tod_nsec_i.value = nsec
                self.pulses.append((int(dut.radio_frame_o.value), int(dut.radio_cycle_o.value),
                                    tod_sec, nsec))
            else:
                dut.tod_sec_i.value = self.rng.getrandbits(48)
                dut.tod_nsec_i.value = self.rng.getrandbits(32)
            event = 0
            if self.event_rate:
                for bit in range(EVENT_BITS):
                    if self.rng.random() < self.event_rate:
                        event |= 1 << bit
            if int(dut.rst_radio_ni.value) and not int(dut.pkt_in_reset_o.value):
                for bit in range(EVENT_BITS):
                    self.events_sent[bit] += event >> bit & 1
            else:
                event = 0
            dut.radio_event_i.value = event
            if int(dut.u_cdc.u_period.valid_o.value):
                self.period_valid_seen.append((self.radio_cycles,
                                               int(dut.u_cdc.u_period.data_o.value)))

    def check_order(self, stream, lost_before=None, until=None):
        """Reads come in write order without duplicates. Words written from cycle lost_before
        (or from the start) up to cycle until (or the end) must all have been read."""
        written = {seq: (word, cycle) for seq, word, cycle in self.written[stream]}
        last = 0
        for seq, word in self.read[stream]:
            assert seq in written, f"stream {stream}: read unknown word {seq}"
            assert written[seq][0] == word, f"stream {stream}: word {seq} corrupted"
            assert seq > last, f"stream {stream}: word {seq} after {last}"
            last = seq
        got = {seq for seq, _ in self.read[stream]}
        must = [seq for seq, _, cycle in self.written[stream]
                if (lost_before is None or cycle >= lost_before)
                and (until is None or cycle <= until)]
        missing = [seq for seq in must if seq not in got]
        assert not missing, f"stream {stream}: {len(missing)} words never read, first {missing[:5]}"

    async def drain(self, cycles=200):
        self.write_rate = 0.0
        self.read_rate = 1.0
        await self.pkt_wait(cycles)

    def final_checks(self):
        self.stop = True
        assert not self.errors, self.errors[0]


def flag_lanes(seq):
    """Lanes that carry the switch flag and start of frame in the word numbered seq."""
    lane = seq % (LANES + 1)
    return 1 << lane if lane < LANES else 0


def epoch_fields(value):
    period = value & ((1 << 24) - 1)
    epoch = (value >> 24) & ((1 << TIME_W) - 1)
    frame = value >> (24 + TIME_W)
    return frame, epoch, period


@cocotb.test()
async def test_fifo_traffic(dut):
    """Random traffic through all eight FIFOs, full and empty phases, checked in order."""
    bench = CdcBench(dut, 21)
    bench.watchdog = 12000
    await bench.start()
    # Full FIFOs on all streams, then one stream written every cycle, then empty ones
    full_seen = 0
    for streams, write_rate, read_rate, cycles in (
            (range(NUM_STREAMS), 0.9, 0.05, 1500), ([5], 1.0, 0.4, 800),
            (range(NUM_STREAMS), 0.3, 0.9, 1500), (range(NUM_STREAMS), 0.7, 0.6, 1500)):
        bench.streams = list(streams)
        bench.write_rate = write_rate
        bench.read_rate = read_rate
        for _ in range(cycles // 10):
            await bench.pkt_wait(10)
            full_seen += sum(1 for s in range(NUM_STREAMS)
                             if field(int(dut.fifo_free_o.value), s, FREE_W) == 0)
    assert full_seen > 100, "FIFOs were hardly ever full"
    await bench.drain()
    for s in range(NUM_STREAMS):
        bench.check_order(s)
        assert len(bench.written[s]) > 100, f"stream {s}: too little traffic"
    bench.final_checks()


@cocotb.test()
async def test_time_and_epoch(dut):
    """Time within its stated lag, epochs with ToD in order, period and frame load updates."""
    bench = CdcBench(dut, 22)
    bench.watchdog = 12000
    bench.pulse_every = 1100
    await bench.start()
    await bench.pkt_wait(3000)

    # Period update, applied at the next pulse
    dut.period_value_i.value = 2200
    dut.period_update_i.value = 1
    await FallingEdge(dut.clk_pkt_i)
    dut.period_update_i.value = 0
    busy_cycles = 0
    while int(dut.update_busy_o.value):
        busy_cycles += 1
        await FallingEdge(dut.clk_pkt_i)
        assert busy_cycles < 40, "update stays busy"
    assert busy_cycles > 0, "update never showed busy"
    dut._log.info(f"period update busy for {busy_cycles} packet cycles")
    dut.frame_load_value_i.value = 0x1234
    dut.frame_load_update_i.value = 1
    await FallingEdge(dut.clk_pkt_i)
    dut.frame_load_update_i.value = 0
    await bench.pkt_wait(3500)
    bench.final_checks()

    # Every pulse shows up as an epoch, in order, with the pulse cycle and its ToD
    frames = [epoch_fields(e[0]) for e in bench.epochs_seen[1:]]
    assert len(frames) >= 5, f"only {len(frames)} epochs crossed"
    pulse_cycles = {cycle: (sec, nsec) for _, cycle, sec, nsec in bench.pulses}
    for (value, sec, nsec, _), (frame, epoch, period) in zip(bench.epochs_seen[1:], frames):
        assert epoch in pulse_cycles, f"epoch {epoch} is not a pulse cycle"
        assert (sec, nsec) == pulse_cycles[epoch], f"ToD of epoch {epoch} differs"
    numbers = [f for f, _, _ in frames]
    assert 0x1234 in numbers, "frame load never applied"
    load_at = numbers.index(0x1234)
    assert numbers[:load_at] == list(range(numbers[0], numbers[0] + load_at))
    assert numbers[load_at:] == list(range(0x1234, 0x1234 + len(numbers) - load_at))
    periods = [p for _, _, p in frames]
    assert PERIOD_RESET in periods and periods[-1] == 2200, f"periods {periods}"
    assert len(bench.lags) > 5000
    dut._log.info(f"time lag from {min(bench.lags)} to {max(bench.lags)} radio cycles")


@cocotb.test()
async def test_events_and_run(dut):
    """Radio events at full and random rates arrive once each, run levels cross both ways."""
    bench = CdcBench(dut, 23)
    bench.watchdog = 8000
    await bench.start()
    bench.event_rate = 0.5
    await bench.pkt_wait(2000)
    bench.event_rate = 1.0
    await bench.pkt_wait(1000)
    bench.event_rate = 0.0
    await bench.pkt_wait(50)
    assert bench.events_seen == bench.events_sent, "event counts differ"
    assert min(bench.events_sent) > 500
    switch_bits = [RADIO_EVENTS * s + SWITCH_TAKEN_BIT for s in range(NUM_STREAMS)]
    assert all(bench.events_seen[bit] == bench.events_sent[bit] > 500 for bit in switch_bits)

    for pattern in (0xA5, 0x5A, 0xFF, 0x00):
        dut.run_pkt_i.value = pattern
        for wait in range(12):
            await FallingEdge(dut.clk_radio_i)
            if int(dut.run_radio_o.value) == pattern:
                break
        assert int(dut.run_radio_o.value) == pattern, "run level did not cross"
        assert wait >= 1, "run level crossed without synchronizer delay"
        dut.run_ack_radio_i.value = pattern
        for wait in range(12):
            await FallingEdge(dut.clk_pkt_i)
            if int(dut.run_ack_pkt_o.value) == pattern:
                break
        assert int(dut.run_ack_pkt_o.value) == pattern, "run acknowledge did not cross"
    bench.final_checks()


async def reset_domain(bench, domain, radio_cycles):
    """Pull one raw reset low at a random moment for a number of radio cycles."""
    dut = bench.dut
    await Timer(bench.rng.randint(1, 5000), unit="ps")
    getattr(dut, f"rst_{domain}_ni").value = 0
    await Timer(radio_cycles * bench.radio_period + bench.rng.randint(1, 1000), unit="ps")
    getattr(dut, f"rst_{domain}_ni").value = 1


@cocotb.test()
async def test_resets_mid_traffic(dut):
    """Each reset alone in mid-traffic, with an access in the first cycle after it ends."""
    bench = CdcBench(dut, 24)
    bench.watchdog = 20000
    bench.pulse_every = 900
    await bench.start()
    bench.event_rate = 0.05
    checked_epoch = 0
    for domain, length in (("radio", 1), ("pkt", 1), ("radio", 30), ("pkt", 25), ("radio", 3)):
        bench.write_rate = 0.8
        bench.read_rate = 0.5
        await bench.pkt_wait(bench.rng.randint(300, 600))
        epoch_before = int(dut.epoch_o.value)
        pulses_before = len(bench.pulses)
        period_seen = len(bench.period_valid_seen)
        bench.written_before = {s: len(bench.written[s]) for s in range(NUM_STREAMS)}
        await reset_domain(bench, domain, length)

        # Once the packet side has blocked, write on the first cycle a FIFO has room again
        for _ in range(40):
            if int(dut.u_cdc.pkt_block.value):
                break
            await bench.pkt_wait(1)
        assert int(dut.u_cdc.pkt_block.value), f"packet side not blocked by the {domain} reset"
        bench.access_after_reset = True
        for _ in range(200):
            await bench.pkt_wait(1)
            if not bench.access_after_reset:
                break
        assert not bench.access_after_reset, f"no FIFO room after the {domain} reset"
        first = bench.pkt_first_free[-1]
        # The packet side keeps its last epoch through a radio reset until the next pulse
        if domain == "radio" and len(bench.pulses) == pulses_before:
            assert int(dut.epoch_o.value) == epoch_before, "epoch changed without a pulse"
            checked_epoch += 1
        await bench.pkt_wait(300)
        # The period goes out again after either reset
        resent = [v for _, v in bench.period_valid_seen[period_seen:]]
        assert PERIOD_RESET in resent, f"period not sent again after the {domain} reset"
        for s in range(NUM_STREAMS):
            bench.check_order(s, lost_before=first, until=bench.pkt_cycles - 150)
        dut._log.info(f"{domain} reset of {length}: first write {first}")
    bench.event_rate = 0.0
    await bench.drain()
    assert checked_epoch > 0, "no radio reset fell between two pulses"

    # Events near a reset may be lost but never doubled, and afterwards they count exactly
    for sent, seen in zip(bench.events_sent, bench.events_seen):
        assert 0 <= sent - seen <= 20, f"events sent {sent}, seen {seen}"
    sent_before = list(bench.events_sent)
    seen_before = list(bench.events_seen)
    bench.event_rate = 0.3
    await bench.pkt_wait(600)
    bench.event_rate = 0.0
    await bench.pkt_wait(30)
    for bit in range(EVENT_BITS):
        assert bench.events_seen[bit] - seen_before[bit] == bench.events_sent[bit] - sent_before[bit]
    for s in range(NUM_STREAMS):
        bench.check_order(s, lost_before=bench.pkt_first_free[-1])
    bench.final_checks()


@cocotb.test()
async def test_flush(dut):
    """A flush drops what the read side has seen, later words still arrive in order."""
    bench = CdcBench(dut, 25)
    bench.watchdog = 8000
    await bench.start()
    bench.streams = [3]
    bench.write_rate = 1.0
    bench.read_rate = 0.0
    await bench.pkt_wait(60)
    assert int(dut.fifo_free_o.value) >> (3 * FREE_W) & 0x1F == 0, "FIFO did not fill"
    before = len(bench.written[3])
    bench.write_rate = 0.0
    await bench.pkt_wait(10)
    bench.flush = 1 << 3
    await FallingEdge(dut.clk_radio_i)
    for _ in range(24):
        await FallingEdge(dut.clk_radio_i)
        assert not int(dut.fifo_rd_valid_o.value) >> 3 & 1, "valid during flush"
    bench.flush = 0
    await bench.pkt_wait(10)
    assert not int(dut.fifo_rd_valid_o.value) >> 3 & 1, "words left after the flush"
    assert bench.read[3] == [], "words read during the flush"
    bench.write_rate = 0.5
    bench.read_rate = 0.7
    await bench.pkt_wait(800)
    await bench.drain()
    after = [seq for seq, _, _ in bench.written[3][before:]]
    got = [seq for seq, _ in bench.read[3]]
    assert got == after and len(after) > 100, "words after the flush lost or reordered"
    bench.final_checks()


@cocotb.test()
async def test_switch_flags_with_samples(dut):
    """Switch flags and frame tags arrive on the lanes, and in the words, they were written with."""
    bench = CdcBench(dut, 26)
    bench.watchdog = 8000
    bench.flag_words = True
    await bench.start()
    bench.write_rate = 0.8
    bench.read_rate = 0.5
    await bench.pkt_wait(2000)
    await bench.drain()
    lane_hits = [0] * LANES
    for s in range(NUM_STREAMS):
        bench.check_order(s)
        for seq, word in bench.read[s]:
            switch = word >> SWITCH_LSB & 0xF
            sof = word >> SOF_LSB & 0xF
            assert switch == flag_lanes(seq), f"stream {s} word {seq}: switch lanes {switch:04b}"
            assert sof == flag_lanes(seq), f"stream {s} word {seq}: start of frame lanes {sof:04b}"
            for lane in range(LANES):
                lane_hits[lane] += switch >> lane & 1
    assert min(lane_hits) > 50, f"switch flags per lane {lane_hits}"
    bench.final_checks()


async def arm_level(bench, pattern):
    """Drive the packet side's arm levels, keeping every fall low for the minimum time."""
    dut = bench.dut
    await FallingEdge(dut.clk_pkt_i)
    dut.switch_arm_pkt_i.value = pattern
    await bench.pkt_wait(ARM_LOW_MIN + 2)


async def radio_arm_follows(bench, pattern, limit=6):
    """Radio cycles until the radio side shows the pattern, failing past the limit."""
    dut = bench.dut
    for wait in range(limit + 1):
        await FallingEdge(dut.clk_radio_i)
        if int(dut.switch_arm_radio_o.value) == pattern:
            return wait
    level = int(dut.switch_arm_radio_o.value)
    raise AssertionError(f"arm level {level:02x}, expected {pattern:02x}")


async def radio_arm_stays_low(bench, radio_cycles):
    dut = bench.dut
    for _ in range(radio_cycles):
        await FallingEdge(dut.clk_radio_i)
        assert int(dut.switch_arm_radio_o.value) == 0, "arm level high on the radio side"


@cocotb.test()
async def test_switch_arm_level(dut):
    """The arm level crosses both ways per stream, and either reset clears it until a new arm."""
    bench = CdcBench(dut, 27)
    bench.watchdog = 8000
    await bench.start()
    assert int(dut.switch_arm_radio_o.value) == 0, "arm level high after reset"

    # Rises and falls per stream, each through the synchronizer
    for pattern in (0xA5, 0x5A, 0xFF, 0x00, 0x81):
        dut.switch_arm_pkt_i.value = pattern
        wait = await radio_arm_follows(bench, pattern)
        assert wait >= 1, "arm level crossed without synchronizer delay"
        await bench.pkt_wait(ARM_LOW_MIN + 2)

    for domain in ("radio", "pkt"):
        await arm_level(bench, 0x00)
        await arm_level(bench, 0xFF)
        await radio_arm_follows(bench, 0xFF)

        # The reset clears the level within four radio cycles and holds it low
        await FallingEdge(dut.clk_pkt_i)
        getattr(dut, f"rst_{domain}_ni").value = 0
        await radio_arm_follows(bench, 0x00, limit=4)
        await radio_arm_stays_low(bench, 20)
        getattr(dut, f"rst_{domain}_ni").value = 1

        # A level left high across the reset is not a new arm
        await radio_arm_stays_low(bench, 60)
        assert not int(dut.u_cdc.radio_block.value), f"radio side blocked after the {domain} reset"

        # A new arm after a fall crosses again
        await arm_level(bench, 0x00)
        await arm_level(bench, 0x3C)
        await radio_arm_follows(bench, 0x3C)
        dut._log.info(f"arm level cleared by the {domain} reset and armed again")
    await arm_level(bench, 0x00)
    bench.final_checks()
