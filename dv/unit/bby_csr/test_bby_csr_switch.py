"""Unit tests of the hitless switch registers of bby_csr against the register model."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import csr_model as m
from csr_model import PendingConfig, StreamConfig
from test_bby_csr import Bench, bits, radio_bits

ARM_LOW_CYCLES = 8
WINDOW_MARGIN = 64
TIME_MASK = (1 << 40) - 1
EPOCH_START = 1_000_000_000
FRAME_START = 100
# Divisible by cps x M for every rate and every M
PERIOD_ALL = 1_720_320


class SwitchBench(Bench):
    def __init__(self, dut, **kwargs):
        super().__init__(dut, **kwargs)
        self.takes = []
        self.low_runs = []

    async def start(self, radio_in_reset=0):
        await super().start(radio_in_reset)
        self.env.frame_now = FRAME_START
        self.env.epoch = EPOCH_START
        self.env.epoch_period = self.model.period
        self.env.time_now = EPOCH_START + 5000
        self.drive_environment()
        cocotb.start_soon(self.switch_monitor())
        await self.cycles(3)

    async def switch_monitor(self):
        """Checks the armed and taken outputs in every cycle and keeps what each take showed."""
        dut = self.dut
        low_run = [1 << 30] * m.NUM_STREAMS
        last_armed = 0
        last_taken = 0
        last_cfg = 0
        while True:
            await FallingEdge(dut.clk_i)
            armed = int(dut.switch_armed_o.value)
            taken = int(dut.switch_taken_o.value)
            cfg = int(dut.stream_cfg_o.value)
            for s in range(m.NUM_STREAMS):
                now_armed = armed >> s & 1
                now_taken = taken >> s & 1
                if now_taken:
                    assert now_armed, f"switch_taken_o[{s}] without switch_armed_o"
                if last_taken >> s & 1:
                    assert not now_armed, f"switch_armed_o[{s}] high after its take"
                    assert not now_taken, f"switch_taken_o[{s}] high for two cycles"
                    self.takes.append({"stream": s, "before": bits(last_cfg, m.STREAM_CFG_W * s,
                                                                  m.STREAM_CFG_W),
                                       "after": bits(cfg, m.STREAM_CFG_W * s, m.STREAM_CFG_W)})
                if now_armed and not last_armed >> s & 1:
                    self.low_runs.append((s, low_run[s]))
                    assert low_run[s] >= ARM_LOW_CYCLES, \
                        f"switch_armed_o[{s}] rose after {low_run[s]} low cycles"
                low_run[s] = 0 if now_armed else low_run[s] + 1
            last_armed, last_taken, last_cfg = armed, taken, cfg

    async def set_frame(self, frame):
        """FRAME_NOW as the packet side sees it, held long enough to start arm frames."""
        self.env.frame_now = frame & 0xFFFF
        self.drive_environment()
        await self.cycles(3)
        self.model.frame_seen()

    async def step_frames(self, count):
        for _ in range(count):
            await self.set_frame(self.env.frame_now + 1)

    async def set_period(self, period):
        await self.write(m.FRAME_PERIOD, period)
        await self.settle()
        self.env.epoch_period = period
        self.drive_environment()
        await self.cycles(3)

    async def access(self, addr, data, strb=0xF):
        """A write with the switch_armed_o value of every cycle from setup to ready."""
        dut = self.dut
        await RisingEdge(dut.clk_i)
        dut.psel_i.value = 1
        dut.penable_i.value = 0
        dut.pwrite_i.value = 1
        dut.paddr_i.value = addr
        dut.pwdata_i.value = data
        dut.pstrb_i.value = strb
        await FallingEdge(dut.clk_i)
        samples = [int(dut.switch_armed_o.value)]
        await RisingEdge(dut.clk_i)
        dut.penable_i.value = 1
        while True:
            await FallingEdge(dut.clk_i)
            samples.append(int(dut.switch_armed_o.value))
            if int(dut.pready_o.value):
                break
            assert len(samples) <= 10, "more than 8 wait states"
        error = bool(int(dut.pslverr_o.value))
        await RisingEdge(dut.clk_i)
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        dut.pwrite_i.value = 0
        return error, samples

    async def checked_write(self, addr, data, expect=None, strb=0xF):
        """A write whose answer must match the model's, and optionally the caller's."""
        model_error, _ = self.model.write(addr, data, strb)
        error, samples = await self.access(addr, data, strb)
        assert error == model_error, f"write 0x{addr:04x} 0x{data:08x}: error {error}"
        if expect is not None:
            assert error == (not expect), f"write 0x{addr:04x} 0x{data:08x}: error {error}"
        return error, samples

    def plain_config(self, rate, interp, decim, coef_set, delay_drop=0, late=20_000,
                     early=None, advance=1000, ahead=2):
        return StreamConfig(rate=rate, packing=self.rng.randrange(3), interp=interp, decim=decim,
                            coef_set=coef_set, delay_drop=delay_drop,
                            early_limit=early if early is not None else late + 300_000,
                            late_limit=late, timing_advance=advance,
                            arm_frame=(self.env.frame_now + ahead) & 0xFFFF,
                            gain=self.rng.getrandbits(18))

    async def run_stream(self, stream, cfg):
        """Configures a stopped stream and enables it, which must be accepted."""
        await self.configure(stream, cfg)
        assert not self.model.enable_refusals(stream), self.model.enable_refusals(stream)
        error, _ = await self.checked_write(m.stream_addr(stream, m.ENABLE), 1, expect=True)
        await self.cycles(4)

    async def set_taps(self, counts):
        for coef_set, taps in counts.items():
            await self.checked_write(m.taps_addr(coef_set), taps, expect=True)

    async def set_pending(self, stream, pending, expect=True):
        junk = self.rng.getrandbits(32)
        await self.checked_write(m.stream_addr(stream, m.PENDING_CFG),
                                 pending.word() | (junk & ~0x7007FF3), expect=expect)
        await self.checked_write(m.stream_addr(stream, m.PENDING_GAIN),
                                 pending.gain | (junk & ~0x3FFFF), expect=expect)

    async def arm(self, stream, frame, expect=None, reason=None):
        """A write of SWITCH with ARM set. Returns the model's refusals and the armed samples."""
        refusals = self.model.arm_refusals(stream, frame & 0xFFFF)
        if reason is not None:
            assert refusals == [reason], f"set-up breaks {refusals}, not only {reason}"
        if expect is not None:
            assert (not refusals) == expect, f"set-up: model refusals {refusals}"
        data = m.SWITCH_ARM | (self.rng.getrandbits(15) << 16) | (frame & 0xFFFF)
        model_error, _ = self.model.write(m.stream_addr(stream, m.SWITCH), data)
        error, samples = await self.access(m.stream_addr(stream, m.SWITCH), data)
        assert error == model_error, \
            f"arm of stream {stream} for frame {frame & 0xFFFF}: error {error}, model {refusals}"
        assert len(samples) == 10, f"arm answered after {len(samples) - 2} wait states"
        if not error:
            assert not samples[-2] >> stream & 1 and samples[-1] >> stream & 1, \
                "switch_armed_o did not rise in the cycle the arm completed"
        return refusals, samples

    async def pulse_events(self, value):
        await FallingEdge(self.dut.clk_i)
        self.dut.radio_event_i.value = value
        await FallingEdge(self.dut.clk_i)
        self.dut.radio_event_i.value = 0

    async def take(self, stream):
        """The radio side reports the switch taken. Returns whether the registers took it."""
        count = len(self.takes)
        before = self.model.cfg[stream].packed()
        expected = self.model.switch_taken(stream)
        await self.pulse_events(radio_bits(stream, "switch_taken"))
        await self.cycles(4)
        new = self.takes[count:]
        if expected:
            assert len(new) == 1 and new[0]["stream"] == stream, f"takes {new}"
            assert new[0]["before"] == before, "CFG in the cycle of the take"
            assert new[0]["after"] == self.model.cfg[stream].packed(), "CFG after the take"
        else:
            assert not new, f"switch_taken_o pulsed for an unarmed stream: {new}"
        return expected

    async def status_reads(self, stream):
        for offset in (m.CFG, m.GAIN, m.SSTATUS, m.PENDING_CFG, m.PENDING_GAIN, m.SWITCH):
            await self.read(m.stream_addr(stream, offset))


async def switch_bench(dut, **kwargs):
    bench = SwitchBench(dut, **kwargs)
    await bench.start()
    return bench


async def refused_unchanged(bench, stream, action):
    """Runs a write that must be refused and checks that it changed nothing."""
    before = bench.snapshot()
    status = bench.model.stream_word(stream, m.SSTATUS)
    result = await action()
    await bench.cycles(3)
    assert bench.snapshot() == before, "a refused write changed an output"
    assert bench.model.stream_word(stream, m.SSTATUS) == status
    await bench.status_reads(stream)
    bench.check_outputs()
    return result


@cocotb.test()
async def test_switch_registers(dut):
    """Reset values, pending values with reserved bits, SWITCH writes that are always refused."""
    bench = await switch_bench(dut)
    rng = bench.rng
    model = bench.model
    assert await bench.read(m.ID) == 0x42424A14
    for s in range(m.NUM_STREAMS):
        assert await bench.read(m.stream_addr(s, m.PENDING_CFG)) == 0x110
        assert await bench.read(m.stream_addr(s, m.PENDING_GAIN)) == 0x20000
        assert await bench.read(m.stream_addr(s, m.SWITCH)) == 0
    bench.check_outputs()

    # Pending values of stopped streams, reserved bits ignored
    for _ in range(3):
        for s in range(m.NUM_STREAMS):
            for offset in (m.PENDING_CFG, m.PENDING_GAIN):
                await bench.checked_write(m.stream_addr(s, offset), rng.getrandbits(32), expect=True)
        for s in range(m.NUM_STREAMS):
            for offset in (m.PENDING_CFG, m.PENDING_GAIN, m.SWITCH):
                await bench.read(m.stream_addr(s, offset))
        bench.check_outputs()

    # SWITCH with ARM clear, partial strobes, and an arm of a stopped stream
    for s in (0, 5, 7):
        for data in (0, 0x7FFFFFFF, rng.getrandbits(31)):
            await refused_unchanged(bench, s, lambda: bench.checked_write(
                m.stream_addr(s, m.SWITCH), data, expect=False))
        for offset in (m.PENDING_CFG, m.PENDING_GAIN, m.SWITCH):
            for strb in (0x0, 0x7, 0xE):
                await refused_unchanged(bench, s, lambda: bench.checked_write(
                    m.stream_addr(s, offset), rng.getrandbits(32) | m.SWITCH_ARM, strb=strb,
                    expect=False))
        await refused_unchanged(bench, s, lambda: bench.arm(s, FRAME_START + 10, expect=False))

    # Offsets past SWITCH hold nothing
    for offset in (0x2C, 0x30, 0x34, 0x38, 0x3C):
        addr = m.stream_addr(rng.randrange(8), offset)
        await refused_unchanged(bench, 0, lambda: bench.checked_write(addr, rng.getrandbits(32),
                                                                      expect=False))
        await bench.read(addr)
    await bench.read_all()
    assert model.switch_frame == [0] * m.NUM_STREAMS


@cocotb.test()
async def test_arm_refusals(dut):
    """Every arm check on its own, its accepted side where it has one, and no change on refusal."""
    bench = await switch_bench(dut, stop_delay=(300, 400))
    model = bench.model
    env = bench.env

    # A period of 32 times an odd number with no factor 3
    await bench.set_period(32 * 153_601)
    await bench.set_taps({0: 16, 1: 24, 2: 24, 3: 0, 4: 49, 5: 30, 6: 12, 7: 40})

    # Stream 3 the subject, stream 4 with its delay drop at the limit of its room
    await bench.run_stream(3, bench.plain_config(1, 3, 4, 1))
    await bench.run_stream(4, bench.plain_config(1, 3, 4, 2, delay_drop=20, late=m.LATE_MIN + 214))
    await bench.step_frames(2)
    base = PendingConfig(rate=1, interp=3, decim=4, coef_set=5, gain=0x1ABCD)
    frame = env.frame_now + 10
    await bench.set_pending(3, base)
    assert model.arm_refusals(3, frame) == []

    async def refused(stream, pending, arm_frame, reason):
        await bench.set_pending(stream, pending)
        await refused_unchanged(bench, stream, lambda: bench.arm(stream, arm_frame, reason=reason))

    def variant(**changes):
        return PendingConfig(**{**base.__dict__, **changes})

    # Pending values
    for changes in ({"interp": 0}, {"interp": 9}, {"decim": 0}, {"decim": 9},
                    {"interp": 4, "decim": 4}, {"interp": 6, "decim": 4}, {"interp": 15}):
        await refused(3, variant(**changes), frame, "ratio")
    await refused(3, variant(rate=3), frame, "codes")
    await refused(3, variant(coef_set=3), frame, "taps")
    await refused(3, variant(coef_set=4), frame, "taps")
    await refused(3, variant(rate=0, interp=5, decim=1), frame, "output_rate")
    await refused(3, variant(rate=2, interp=3, decim=4), frame, "period")
    await refused(3, variant(rate=1, interp=1, decim=3), frame, "period")
    await refused(4, variant(interp=1, decim=4), frame, "drop_room")
    await refused(4, variant(interp=1, decim=2), frame, "drop_room")

    # Room for the delay drop exactly met, and the top of the output rate
    for stream, pending in ((4, variant()), (3, variant(rate=0, interp=4, decim=1))):
        await bench.set_pending(stream, pending)
        await bench.arm(stream, frame, expect=True)
        assert await bench.take(stream)

    # Frame distance, with the packet side's time far before the epoch so that
    # even the windows of past frames are closed
    await bench.set_pending(3, base)
    env.time_now = env.epoch - (1 << 38)
    bench.drive_environment()
    for distance in (0, 1, 32768, 40000, 65535):
        await refused_unchanged(bench, 3, lambda: bench.arm(3, env.frame_now + distance,
                                                            reason="distance"))
    for distance in (2, 32767):
        await bench.arm(3, env.frame_now + distance, expect=True)
        await bench.status_reads(3)
        assert await bench.take(3)
    env.time_now = EPOCH_START + 5000
    bench.drive_environment()

    # Arm frame not started: S must lie after it
    await bench.run_stream(5, bench.plain_config(1, 3, 4, 1, ahead=6))
    await bench.set_pending(5, base)
    for distance in (2, 5, 6):
        await refused_unchanged(bench, 5, lambda: bench.arm(5, env.frame_now + distance,
                                                            reason="arm_frame"))
    await bench.arm(5, env.frame_now + 7, expect=True)
    assert await bench.take(5)

    # Once started, a frame number that has wrapped past it no longer matters
    await bench.run_stream(6, bench.plain_config(1, 3, 4, 1, ahead=30))
    await bench.set_pending(6, base)
    await bench.step_frames(6)
    far = env.frame_now - 30_000
    await bench.set_frame(far)
    await bench.arm(5, far + 100, expect=True)
    await refused_unchanged(bench, 6, lambda: bench.arm(6, far + 100, reason="arm_frame"))
    await bench.arm(6, far + 30_000 + 30 - 6 + 1, expect=True)
    for stream in (5, 6):
        assert await bench.take(stream)

    # Window of sample 0 of frame S, 64 cycles on each side
    frame = env.frame_now + 3
    opened = model.window_time(3, frame)
    env.time_now = opened + WINDOW_MARGIN
    bench.drive_environment()
    await refused_unchanged(bench, 3, lambda: bench.arm(3, frame, reason="window"))
    env.time_now = opened - WINDOW_MARGIN
    bench.drive_environment()
    await bench.arm(3, frame, expect=True)
    assert await bench.take(3)
    env.time_now = EPOCH_START + 5000
    bench.drive_environment()

    # Already armed
    frame = env.frame_now + 10
    await bench.arm(3, frame, expect=True)
    await refused_unchanged(bench, 3, lambda: bench.arm(3, frame + 1, reason="armed"))
    assert await bench.take(3)

    # Not running: stopped, then stopping
    await bench.configure(7, bench.plain_config(1, 3, 4, 1))
    await bench.set_pending(7, base)
    await refused_unchanged(bench, 7, lambda: bench.arm(7, frame, reason="not_running"))
    await bench.checked_write(m.stream_addr(4, m.ENABLE), 0, expect=True)
    assert model.not_stopped(4)
    await bench.set_pending(4, base)
    # A stop also forgets that the arm frame has started
    frame = env.frame_now + max(2, m.frame_distance(model.cfg[4].arm_frame, env.frame_now) + 1)
    await refused_unchanged(bench, 4, lambda: bench.arm(4, frame, reason="not_running"))

    # Budget: three streams at 1/4 and the stopping one still count
    for s in (0, 1, 2):
        await bench.run_stream(s, bench.plain_config(0, 1, 1, 0))
    await bench.step_frames(2)
    await refused(3, variant(rate=0, interp=1, decim=1), env.frame_now + 10, "budget")
    await bench.settle()
    await bench.read_all()
    bench.check_outputs()


@cocotb.test()
async def test_switch_budget(dut):
    """The engine budget with armed streams at their largest rate, in arms and enables."""
    bench = await switch_bench(dut)
    model = bench.model
    env = bench.env
    await bench.set_taps({c: 8 for c in range(8)})

    async def stop_all():
        for s in range(m.NUM_STREAMS):
            if model.enable[s]:
                await bench.checked_write(m.stream_addr(s, m.ENABLE), 0, expect=True)
        await bench.settle()

    # Six streams at 3/2 from 122.88 and stream 0 at 2/1 from 30.72, which arms 2/1 from 122.88
    await bench.run_stream(0, bench.plain_config(2, 2, 1, 0))
    for s in range(1, 7):
        await bench.run_stream(s, bench.plain_config(0, 3, 2, s))
    await bench.step_frames(2)
    await bench.set_pending(0, PendingConfig(rate=0, interp=2, decim=1, coef_set=7))
    await bench.arm(0, env.frame_now + 5, expect=True)
    await bench.configure(7, bench.plain_config(0, 3, 2, 7))
    assert model.enable_refusals(7) == ["block_rate"]
    await refused_unchanged(bench, 7, lambda: bench.checked_write(m.stream_addr(7, m.ENABLE), 1,
                                                                   expect=False))
    assert await bench.take(0)
    await bench.cycles(12)
    await refused_unchanged(bench, 7, lambda: bench.checked_write(m.stream_addr(7, m.ENABLE), 1,
                                                                   expect=False))
    await stop_all()

    # A full engine: a coefficient-only switch and 3/2 at 122.88 to 3/1 at 61.44
    for s in range(m.NUM_STREAMS):
        await bench.run_stream(s, bench.plain_config(0, 3, 2, s))
    await bench.step_frames(2)
    await bench.set_pending(2, PendingConfig(rate=0, interp=3, decim=2, coef_set=6, gain=0x123))
    await bench.arm(2, env.frame_now + 4, expect=True)
    await bench.set_pending(5, PendingConfig(rate=1, interp=3, decim=1, coef_set=5))
    await bench.arm(5, env.frame_now + 4, expect=True)
    await bench.set_pending(6, PendingConfig(rate=0, interp=1, decim=1, coef_set=6))
    await refused_unchanged(bench, 6, lambda: bench.arm(6, env.frame_now + 4, reason="budget"))
    for s in (2, 5):
        assert await bench.take(s)
    await stop_all()

    # 4/1 from 30.72 to 3/2 from 122.88 counts at 1/8, so the engine is full after it
    for s in range(6):
        await bench.run_stream(s, bench.plain_config(0, 3, 2, s))
    await bench.run_stream(6, bench.plain_config(2, 4, 1, 6))
    await bench.step_frames(2)
    await bench.set_pending(6, PendingConfig(rate=0, interp=3, decim=2, coef_set=7))
    await bench.arm(6, env.frame_now + 4, expect=True)
    await bench.configure(7, bench.plain_config(0, 3, 2, 7))
    assert not model.enable_refusals(7)
    await bench.checked_write(m.stream_addr(7, m.ENABLE), 1, expect=True)
    await bench.cycles(4)
    assert await bench.take(6)
    await stop_all()

    # The junction rate as the largest: 4/1 from 122.88 to 1/1 from 122.88 counts at 1
    await bench.run_stream(0, bench.plain_config(0, 4, 1, 0))
    await bench.run_stream(1, bench.plain_config(2, 1, 8, 1))
    await bench.step_frames(2)
    await bench.set_pending(0, PendingConfig(rate=0, interp=1, decim=1, coef_set=2))
    await refused_unchanged(bench, 0, lambda: bench.arm(0, env.frame_now + 4, reason="budget"))
    await bench.checked_write(m.stream_addr(1, m.ENABLE), 0, expect=True)
    await bench.settle()
    await bench.arm(0, env.frame_now + 4, expect=True)
    await bench.configure(1, bench.plain_config(2, 1, 8, 1))
    assert model.enable_refusals(1) == ["block_rate"]
    await bench.checked_write(m.stream_addr(1, m.ENABLE), 1, expect=False)
    assert await bench.take(0)
    await bench.cycles(12)
    await bench.checked_write(m.stream_addr(1, m.ENABLE), 1, expect=True)
    await stop_all()

    # Random streams, arms, takes and stops against the model
    await bench.set_period(PERIOD_ALL)
    rng = bench.rng
    ratios = [(l, d) for l in range(1, 9) for d in range(1, 9) if m.gcd(l, d) == 1]

    def random_ratio(rate):
        cps = m.CYCLES_PER_SAMPLE[rate]
        return rng.choice([(l, d) for l, d in ratios if l <= d * cps])

    for trial in range(160):
        s = rng.randrange(m.NUM_STREAMS)
        action = rng.random()
        if not model.not_stopped(s):
            rate = rng.choice([0, 0, 1, 2])
            interp, decim = random_ratio(rate)
            await bench.configure(s, bench.plain_config(rate, interp, decim, rng.randrange(8)))
            error, _ = await bench.checked_write(m.stream_addr(s, m.ENABLE), 1)
            if not error:
                await bench.cycles(4)
                await bench.step_frames(2)
        elif model.switch_armed[s]:
            if action < 0.7:
                assert await bench.take(s)
            else:
                await bench.checked_write(m.stream_addr(s, m.ENABLE), 0, expect=True)
            # The budget keeps counting a switch that has just cleared for a few cycles
            await bench.cycles(12)
        elif model.enable[s]:
            if action < 0.8:
                rate = rng.choice([0, 0, 1, 2])
                interp, decim = random_ratio(rate)
                await bench.set_pending(s, PendingConfig(rate=rate, interp=interp, decim=decim,
                                                         coef_set=rng.randrange(8)))
                await bench.arm(s, env.frame_now + rng.randint(3, 500))
            else:
                await bench.checked_write(m.stream_addr(s, m.ENABLE), 0, expect=True)
        else:
            await bench.settle()
        if trial % 40 == 39:
            await bench.settle()
            await bench.read_all()
            bench.check_outputs()


@cocotb.test()
async def test_switch_protection(dut):
    """Pending registers, SWITCH and the pending coefficient set are refused while armed."""
    bench = await switch_bench(dut, stop_delay=(200, 300))
    rng = bench.rng
    model = bench.model
    env = bench.env
    await bench.set_taps({c: 10 + c for c in range(8)})
    await bench.run_stream(2, bench.plain_config(0, 3, 2, 1))
    await bench.step_frames(2)
    pending = PendingConfig(rate=1, interp=2, decim=1, coef_set=6, gain=0x3FFFF)
    await bench.set_pending(2, pending)
    await bench.arm(2, env.frame_now + 3, expect=True)

    # Writes refused while armed
    for offset in (m.PENDING_CFG, m.PENDING_GAIN):
        await refused_unchanged(bench, 2, lambda: bench.checked_write(
            m.stream_addr(2, offset), rng.getrandbits(32), expect=False))
    for data in (m.SWITCH_ARM | (env.frame_now + 9), env.frame_now + 9, 0):
        await refused_unchanged(bench, 2, lambda: bench.checked_write(
            m.stream_addr(2, m.SWITCH), data, expect=False))
    for addr in (m.taps_addr(6), m.coef_addr(6, 0), m.coef_addr(6, 47), m.taps_addr(1),
                 m.coef_addr(1, 5)):
        await refused_unchanged(bench, 2, lambda: bench.checked_write(addr, rng.getrandbits(18),
                                                                      expect=False))

    # Other sets and other streams' pending values stay writable
    await bench.checked_write(m.taps_addr(3), 33, expect=True)
    await bench.checked_write(m.coef_addr(3, 7), rng.getrandbits(18), expect=True)
    await bench.set_pending(4, PendingConfig(rate=2, interp=1, decim=1, coef_set=6))
    await bench.read_coefs(sets=[3, 6])

    # After the take the set is in use by CFG, and the old set is free
    assert await bench.take(2)
    await bench.checked_write(m.taps_addr(6), 5, expect=False)
    await bench.checked_write(m.taps_addr(1), 5, expect=True)
    await bench.set_pending(2, PendingConfig(rate=0, interp=3, decim=2, coef_set=3))

    # Armed again on set 3, then cancelled: the set is free once the stop starts
    await bench.arm(2, env.frame_now + 3, expect=True)
    await bench.checked_write(m.coef_addr(3, 2), 1, expect=False)
    await bench.checked_write(m.stream_addr(2, m.ENABLE), 0, expect=True)
    assert model.not_stopped(2)
    await bench.checked_write(m.coef_addr(3, 2), 2, expect=True)
    await bench.checked_write(m.taps_addr(6), 6, expect=False)
    await bench.set_pending(2, PendingConfig(rate=2, interp=1, decim=2, coef_set=0))
    await bench.settle()
    await bench.checked_write(m.taps_addr(6), 6, expect=True)
    await bench.read_all()
    await bench.read_coefs(sets=[1, 3, 6])
    bench.check_outputs()


@cocotb.test()
async def test_switch_taken(dut):
    """A take copies the pending values, sets status and interrupt, and pulses switch_taken_o once."""
    bench = await switch_bench(dut)
    model = bench.model
    env = bench.env
    await bench.set_taps({c: 20 for c in range(8)})
    await bench.write(m.IRQ_ENABLE, 1 << m.IRQ_SWITCH_DONE)
    await bench.run_stream(1, bench.plain_config(1, 3, 4, 0))
    await bench.run_stream(6, bench.plain_config(2, 8, 1, 2))
    await bench.step_frames(2)
    await bench.set_pending(1, PendingConfig(rate=0, interp=3, decim=2, coef_set=4, gain=0x15555))
    await bench.set_pending(6, PendingConfig(rate=1, interp=1, decim=2, coef_set=5, gain=0x0AAAA))
    await bench.arm(1, env.frame_now + 3, expect=True)
    await bench.arm(6, env.frame_now + 40, expect=True)
    bench.check_outputs()

    # Taken events of streams without a switch change nothing
    for s in (0, 3, 7):
        assert not await bench.take(s)
    assert int(dut.irq_o.value) == 0

    # Stream 1 takes its switch, with the old CFG in the pulse cycle
    old = model.cfg[1].packed()
    assert await bench.take(1)
    assert bench.takes[-1]["before"] == old and bench.takes[-1]["after"] != old
    await bench.cycles(2)
    assert int(dut.irq_o.value) == 1
    await bench.status_reads(1)
    await bench.status_reads(6)
    await bench.read(m.IRQ_STATUS)
    bench.check_outputs()

    # STATUS bits clear by writing ones, the interrupt separately
    await bench.checked_write(m.stream_addr(1, m.SSTATUS), m.STATUS_SWITCH_CANCELLED, expect=True)
    await bench.read(m.stream_addr(1, m.SSTATUS))
    await bench.checked_write(m.stream_addr(1, m.SSTATUS), 0xFFFFFFFF, expect=True)
    await bench.read(m.stream_addr(1, m.SSTATUS))
    await bench.checked_write(m.IRQ_STATUS, 1 << m.IRQ_SWITCH_DONE, expect=True)
    await bench.cycles(3)
    assert int(dut.irq_o.value) == 0
    await bench.read(m.IRQ_STATUS)

    # A second switch of the same stream, and stream 6 in between
    await bench.set_pending(1, PendingConfig(rate=2, interp=1, decim=1, coef_set=6, gain=7))
    await bench.arm(1, env.frame_now + 2, expect=True)
    assert await bench.take(6)
    assert await bench.take(1)
    assert not await bench.take(1)
    await bench.status_reads(1)
    await bench.status_reads(6)

    # Taken events are counted nowhere
    await bench.read_counters()
    await bench.read(m.IRQ_STATUS)
    assert [t["stream"] for t in bench.takes] == [1, 6, 1]
    await bench.read_all()
    bench.check_outputs()


@cocotb.test()
async def test_switch_cancel(dut):
    """Every kind of stop cancels an armed switch, also in the cycle of its take."""
    bench = await switch_bench(dut, stop_delay=(20, 40))
    model = bench.model
    env = bench.env
    await bench.set_taps({c: 20 for c in range(8)})

    async def armed_streams(streams):
        for s in streams:
            if not model.enable[s]:
                await bench.configure(s, bench.plain_config(0, 3, 2, s))
                await bench.checked_write(m.stream_addr(s, m.ENABLE), 1, expect=True)
        await bench.step_frames(2)
        for s in streams:
            await bench.set_pending(s, PendingConfig(rate=1, interp=2, decim=1, coef_set=(s + 1) % 8,
                                                     gain=bench.rng.getrandbits(18)))
            await bench.arm(s, env.frame_now + 5, expect=True)

    async def after_cancel(streams):
        await bench.cycles(3)
        for s in streams:
            assert model.switch_cancelled[s] and not model.switch_armed[s]
            await bench.status_reads(s)
        bench.check_outputs()
        for s in streams:
            assert not await bench.take(s)
        await bench.settle()
        for s in streams:
            await bench.checked_write(m.stream_addr(s, m.SSTATUS), m.STATUS_SWITCH_CANCELLED)
            await bench.read(m.stream_addr(s, m.SSTATUS))

    # The write that clears ENABLE: the armed output falls as it completes
    await armed_streams([2])
    count = len(bench.takes)
    _, samples = await bench.checked_write(m.stream_addr(2, m.ENABLE), 0, expect=True)
    assert samples[-2] >> 2 & 1 and not samples[-1] >> 2 & 1, f"armed samples {samples}"
    await after_cancel([2])

    # Arm missed, then a radio reset with two streams armed
    await armed_streams([3])
    await bench.pulse_events(radio_bits(3, "arm_missed"))
    model.radio_event(3, arm_missed=True)
    await after_cancel([3])
    await armed_streams([4, 5])
    await FallingEdge(dut.clk_i)
    bench.set_radio_reset(1)
    model.radio_reset()
    await bench.cycles(6)
    bench.set_radio_reset(0)
    await after_cancel([4, 5])

    # Taken in the cycle of an arm-missed stop: the take counts and the stop goes on
    await armed_streams([6])
    await bench.pulse_events(radio_bits(6, "arm_missed", "switch_taken"))
    assert model.switch_taken(6)
    model.radio_event(6, arm_missed=True)
    await bench.cycles(3)
    assert model.switch_done[6] and not model.switch_cancelled[6]
    assert len(bench.takes) == count + 1, "a take in the cycle of a stop did not pulse switch_taken_o"
    count += 1

    # A take swept across the write that clears ENABLE
    outcomes = []
    for offset in range(-2, 8):
        await armed_streams([7])
        before = len(bench.takes)
        model_cfg = model.cfg[7].packed()
        task = cocotb.start_soon(bench.access(m.stream_addr(7, m.ENABLE), 0))
        await FallingEdge(dut.clk_i)
        for _ in range(offset + 2):
            await FallingEdge(dut.clk_i)
        dut.radio_event_i.value = radio_bits(7, "switch_taken")
        await FallingEdge(dut.clk_i)
        dut.radio_event_i.value = 0
        error, _ = await task
        assert not error
        await bench.cycles(3)
        taken = len(bench.takes) > before
        if taken:
            model.switch_taken(7)
            assert bench.takes[-1]["before"] == model_cfg
        model.write(m.stream_addr(7, m.ENABLE), 0)
        outcomes.append(int(taken))
        assert model.switch_done[7] != model.switch_cancelled[7]
        await bench.status_reads(7)
        bench.check_outputs()
        await bench.settle()
        await bench.checked_write(m.stream_addr(7, m.SSTATUS), 0x18, expect=True)
    assert outcomes[0] == 1 and outcomes[-1] == 0, f"taken by offset {outcomes}"
    assert outcomes == sorted(outcomes, reverse=True), f"taken by offset {outcomes}"
    await bench.read(m.IRQ_STATUS)
    await bench.read_all()


@cocotb.test()
async def test_switch_low_time(dut):
    """An arm right after a take keeps switch_armed_o low for eight cycles or is refused."""
    bench = await switch_bench(dut)
    model = bench.model
    env = bench.env
    await bench.set_taps({c: 20 for c in range(8)})
    await bench.run_stream(1, bench.plain_config(0, 3, 2, 0))
    await bench.step_frames(2)
    await bench.set_pending(1, PendingConfig(rate=0, interp=3, decim=2, coef_set=0))
    accepted = []
    for offset in range(-4, 14):
        if not model.switch_armed[1]:
            await bench.arm(1, env.frame_now + 4, expect=True)
        await bench.cycles(2)
        runs = len(bench.low_runs)
        data = m.SWITCH_ARM | (env.frame_now + 6)
        task = cocotb.start_soon(bench.access(m.stream_addr(1, m.SWITCH), data))
        await FallingEdge(dut.clk_i)
        for _ in range(offset + 4):
            await FallingEdge(dut.clk_i)
        dut.radio_event_i.value = radio_bits(1, "switch_taken")
        await FallingEdge(dut.clk_i)
        dut.radio_event_i.value = 0
        error, samples = await task
        await bench.cycles(2)
        assert model.switch_taken(1)
        armed_at = [value >> 1 & 1 for value in samples]
        # Refused whenever the switch was armed in the first access cycle,
        # which includes a take in the commit cycle
        assert error == bool(armed_at[1]), f"offset {offset}: error {error}, armed {armed_at}"
        if not error:
            model.write(m.stream_addr(1, m.SWITCH), data)
            assert bench.low_runs[runs:] and bench.low_runs[-1][1] >= ARM_LOW_CYCLES
            accepted.append(bench.low_runs[-1][1])
        await bench.status_reads(1)
        bench.check_outputs()
    assert accepted and min(accepted) == ARM_LOW_CYCLES, f"low runs {accepted}"
    if model.switch_armed[1]:
        assert await bench.take(1)


@cocotb.test()
async def test_window_boundary(dut):
    """The window-opened check 64 cycles on each side, with wraps and small periods."""
    bench = await switch_bench(dut, stop_delay=(10, 20))
    rng = bench.rng
    model = bench.model
    env = bench.env
    await bench.set_taps({c: 20 for c in range(8)})
    await bench.set_period(PERIOD_ALL)
    geometries = [
        (EPOCH_START, PERIOD_ALL, 1000, 400_000, 2),
        (TIME_MASK - 3000, PERIOD_ALL, 50_000, 100, 3),
        (TIME_MASK - 1_000_000, 1024, 900, (1 << 24) - 1, 16_000),
        (12345, 1024, 0, (1 << 24) - 1, 16_500),
        (rng.getrandbits(40), (1 << 24) - 1, (1 << 23), 5000, 2),
        (rng.getrandbits(40), 1 << 20, 123, 1 << 23, 30_000),
        (rng.getrandbits(40), 4_915_200, 4_915_000, 4_915_000, 32767),
    ]
    for _ in range(5):
        geometries.append((rng.getrandbits(40), rng.randint(1024, 1 << 22), rng.randrange(1 << 22),
                           rng.randrange(1 << 24), rng.randint(2, 32767)))
    stream = 2
    for epoch, period, advance, early, distance in geometries:
        if (distance * period) >> 38:
            continue
        if model.enable[stream]:
            await bench.checked_write(m.stream_addr(stream, m.ENABLE), 0, expect=True)
            await bench.settle()
        late = m.LATE_MIN + 10
        cfg = bench.plain_config(0, 3, 2, 0, late=late, early=max(early, late + 1),
                                 advance=min(advance, PERIOD_ALL - m.D_ALIGN - 1))
        await bench.run_stream(stream, cfg)
        await bench.step_frames(2)
        await bench.set_pending(stream, PendingConfig(rate=0, interp=3, decim=2, coef_set=1))
        env.epoch = epoch
        env.epoch_period = period
        frame = env.frame_now + distance
        opened = model.window_time(stream, frame)
        for side in (WINDOW_MARGIN, -WINDOW_MARGIN, rng.randint(WINDOW_MARGIN, 1 << 30),
                     -rng.randint(WINDOW_MARGIN, 1 << 30)):
            env.time_now = (opened + side) & TIME_MASK
            bench.drive_environment()
            await bench.cycles(2)
            if side > 0:
                await refused_unchanged(bench, stream, lambda: bench.arm(stream, frame,
                                                                         reason="window"))
            else:
                await bench.arm(stream, frame, expect=True)
                assert await bench.take(stream)
                await bench.cycles(10)
        env.epoch, env.epoch_period = EPOCH_START, model.period
        env.time_now = EPOCH_START + 5000
        bench.drive_environment()
    await bench.read_all()
    bench.check_outputs()


@cocotb.test()
async def test_write_meets_take(dut):
    """Pending and coefficient writes swept across a take or a cancel follow the commit cycle."""
    bench = await switch_bench(dut, stop_delay=(300, 400))
    model = bench.model
    env = bench.env
    await bench.set_taps({c: 20 for c in range(8)})
    await bench.run_stream(1, bench.plain_config(0, 3, 2, 0))
    await bench.step_frames(2)

    # PENDING_GAIN swept across a take
    outcomes = []
    for offset in range(-3, 7):
        await bench.set_pending(1, PendingConfig(rate=0, interp=3, decim=2, coef_set=0,
                                                 gain=offset + 10))
        await bench.arm(1, env.frame_now + 4, expect=True)
        data = 0x100 + offset
        task = cocotb.start_soon(bench.access(m.stream_addr(1, m.PENDING_GAIN), data))
        await FallingEdge(dut.clk_i)
        for _ in range(offset + 2):
            await FallingEdge(dut.clk_i)
        dut.radio_event_i.value = radio_bits(1, "switch_taken")
        await FallingEdge(dut.clk_i)
        dut.radio_event_i.value = 0
        error, samples = await task
        await bench.cycles(3)
        assert model.switch_taken(1)
        armed_at_commit = samples[-2] >> 1 & 1
        assert error == bool(armed_at_commit), f"offset {offset}: error {error}, {samples}"
        if not error:
            model.write(m.stream_addr(1, m.PENDING_GAIN), data)
        outcomes.append(int(error))
        await bench.status_reads(1)
        bench.check_outputs()
    assert outcomes[0] == 0 and outcomes[-1] == 1, f"refused by offset {outcomes}"
    assert outcomes == sorted(outcomes), f"refused by offset {outcomes}"

    # A tap count of the pending set swept across an arm-missed cancel
    outcomes = []
    for offset in range(-3, 7):
        await bench.configure(3, bench.plain_config(0, 3, 2, 2))
        await bench.checked_write(m.stream_addr(3, m.ENABLE), 1, expect=True)
        await bench.step_frames(2)
        await bench.set_pending(3, PendingConfig(rate=0, interp=3, decim=2, coef_set=5))
        await bench.arm(3, env.frame_now + 4, expect=True)
        data = 10 + offset % 5
        task = cocotb.start_soon(bench.access(m.taps_addr(5), data))
        await FallingEdge(dut.clk_i)
        for _ in range(offset + 2):
            await FallingEdge(dut.clk_i)
        dut.radio_event_i.value = radio_bits(3, "arm_missed")
        await FallingEdge(dut.clk_i)
        dut.radio_event_i.value = 0
        error, samples = await task
        model.radio_event(3, arm_missed=True)
        armed_at_commit = samples[-2] >> 3 & 1
        assert error == bool(armed_at_commit), f"offset {offset}: error {error}, {samples}"
        if not error:
            model.write(m.taps_addr(5), data)
        outcomes.append(int(error))
        await bench.read(m.taps_addr(5))
        await bench.settle()
        await bench.status_reads(3)
    assert outcomes[0] == 0 and outcomes[-1] == 1, f"refused by offset {outcomes}"
    assert outcomes == sorted(outcomes), f"refused by offset {outcomes}"
    await bench.read(m.IRQ_STATUS)
    await bench.read_all()
    bench.check_outputs()


# Sub-sample timing advance

def phase_config(bench, phase, rate=0, interp=1, decim=1, coef_set=0):
    cfg = bench.plain_config(rate, interp, decim, coef_set)
    cfg.phase = phase
    return cfg


@cocotb.test()
async def test_phase_registers(dut):
    """The phase fields of CFG and PENDING_CFG read back and reach the outputs."""
    bench = await switch_bench(dut)
    rng = bench.rng
    model = bench.model
    for s in range(m.NUM_STREAMS):
        assert await bench.read(m.stream_addr(s, m.CFG)) == 0x110
        assert await bench.read(m.stream_addr(s, m.PENDING_CFG)) == 0x110

    # Every value in every stream, the other fields and reserved bits random
    for phase in range(8):
        for s in range(m.NUM_STREAMS):
            for offset in (m.CFG, m.PENDING_CFG):
                data = (rng.getrandbits(32) & ~0x7000000) | phase << 24
                await bench.checked_write(m.stream_addr(s, offset), data, expect=True)
            assert model.cfg[s].phase == phase and model.pending[s].phase == phase
        for s in range(m.NUM_STREAMS):
            for offset in (m.CFG, m.PENDING_CFG):
                await bench.read(m.stream_addr(s, offset))
        bench.check_outputs()

    # A phase field alone, with the neighbouring bits left clear
    for s in (0, 4, 7):
        for offset in (m.CFG, m.PENDING_CFG):
            await bench.checked_write(m.stream_addr(s, offset), 5 << 24, expect=True)
            assert await bench.read(m.stream_addr(s, offset)) == 5 << 24
    bench.check_outputs()

    # CFG of a running stream is refused and keeps its phase, PENDING_CFG is not
    await bench.set_taps({0: 20})
    await bench.run_stream(2, phase_config(bench, 3, decim=4))
    await refused_unchanged(bench, 2, lambda: bench.checked_write(
        m.stream_addr(2, m.CFG), phase_config(bench, 1, decim=4).cfg_word(), expect=False))
    assert model.cfg[2].phase == 3
    await bench.checked_write(m.stream_addr(2, m.PENDING_CFG),
                              PendingConfig(decim=4, phase=2).word(), expect=True)
    await bench.status_reads(2)
    bench.check_outputs()


@cocotb.test()
async def test_phase_enable(dut):
    """Enable refused when the phase reaches M or leaves too few taps, accepted at the edges."""
    bench = await switch_bench(dut)
    rng = bench.rng
    model = bench.model
    await bench.set_period(PERIOD_ALL)
    stream = 3

    async def attempt(cfg, taps, reason):
        if model.taps[cfg.coef_set] != taps:
            await bench.checked_write(m.taps_addr(cfg.coef_set), taps, expect=True)
        await bench.configure(stream, cfg)
        refusals = model.enable_refusals(stream)
        assert refusals == ([reason] if reason else []), f"set-up breaks {refusals}"
        error, _ = await bench.checked_write(m.stream_addr(stream, m.ENABLE), 1,
                                             expect=reason is None)
        await bench.read(m.stream_addr(stream, m.CFG))
        if not error:
            await bench.checked_write(m.stream_addr(stream, m.ENABLE), 0, expect=True)
            await bench.settle()

    # The phase against M, with M = 1 allowing only phase 0
    for decim in range(1, 9):
        await attempt(phase_config(bench, decim - 1, decim=decim), 24, None)
        if decim < 8:
            await attempt(phase_config(bench, decim, decim=decim), 24, "phase")
        for phase in range(decim + 1, 8):
            await attempt(phase_config(bench, phase, decim=decim), 24, "phase")

    # Tap count plus phase against 48
    for decim, phase in ((2, 1), (5, 4), (8, 7), (3, 2)):
        taps = m.TAPS_MAX - phase
        await attempt(phase_config(bench, phase, decim=decim, coef_set=phase), taps, None)
        await attempt(phase_config(bench, phase, decim=decim, coef_set=phase), taps + 1,
                      "phase_taps")
    await attempt(phase_config(bench, 0, decim=3, coef_set=5), m.TAPS_MAX, None)
    await attempt(phase_config(bench, 1, interp=2, decim=3, coef_set=5), m.TAPS_MAX,
                  "phase_taps")

    # The set of a running stream at the edge keeps its tap count
    await bench.checked_write(m.taps_addr(6), m.TAPS_MAX - 5, expect=True)
    await bench.run_stream(stream, phase_config(bench, 5, rate=1, interp=3, decim=7, coef_set=6))
    for taps in (m.TAPS_MAX, m.TAPS_MAX - 5, 1):
        await refused_unchanged(bench, stream, lambda: bench.checked_write(
            m.taps_addr(6), taps, expect=False))
    await bench.checked_write(m.stream_addr(stream, m.ENABLE), 0, expect=True)
    await bench.settle()

    # Random phases, ratios and tap counts against the model
    ratios = [(l, d) for l in range(1, 9) for d in range(1, 9) if m.gcd(l, d) == 1 and l <= 4 * d]
    for _ in range(60):
        interp, decim = rng.choice(ratios)
        coef_set = rng.randrange(8)
        cfg = phase_config(bench, rng.randrange(8), interp=interp, decim=decim, coef_set=coef_set)
        await bench.checked_write(m.taps_addr(coef_set), rng.choice([1, 40, 41, 44, 47, 48]),
                                  expect=True)
        await bench.configure(stream, cfg)
        error, _ = await bench.checked_write(m.stream_addr(stream, m.ENABLE), 1)
        if not error:
            await bench.checked_write(m.stream_addr(stream, m.ENABLE), 0, expect=True)
            await bench.settle()
    await bench.read_all()
    bench.check_outputs()


@cocotb.test()
async def test_phase_arm(dut):
    """The arm checks the pending phase against the pending M and the pending set's taps."""
    bench = await switch_bench(dut)
    model = bench.model
    env = bench.env
    await bench.set_period(PERIOD_ALL)
    await bench.set_taps({0: 30, 1: 48, 2: 45, 3: 42, 4: 20, 5: 44})

    # CFG with a large phase, which the pending view must not use
    await bench.run_stream(1, phase_config(bench, 6, interp=3, decim=7, coef_set=0))
    await bench.step_frames(2)
    frame = env.frame_now + 10

    async def attempt(pending, reason):
        await bench.set_pending(1, pending)
        if reason:
            await refused_unchanged(bench, 1, lambda: bench.arm(1, frame, reason=reason))
        else:
            await bench.arm(1, frame, reason=None, expect=True)
            assert await bench.take(1)
            await bench.status_reads(1)

    # Pending phase against pending M
    for decim, interp in ((1, 1), (2, 3), (4, 1), (7, 2), (8, 3)):
        await attempt(PendingConfig(rate=0, interp=interp, decim=decim, coef_set=4,
                                    phase=decim - 1), None)
        for phase in range(decim, 8):
            await attempt(PendingConfig(rate=0, interp=interp, decim=decim, coef_set=4,
                                        phase=phase), "phase")

    # Pending set's taps plus pending phase against 48
    for coef_set, phase in ((2, 3), (3, 6), (5, 4)):
        await attempt(PendingConfig(rate=0, interp=1, decim=8, coef_set=coef_set, phase=phase),
                      None)
        await attempt(PendingConfig(rate=0, interp=1, decim=8, coef_set=coef_set,
                                    phase=phase + 1), "phase_taps")
    await attempt(PendingConfig(rate=1, interp=1, decim=2, coef_set=1, phase=0), None)
    await attempt(PendingConfig(rate=1, interp=1, decim=2, coef_set=1, phase=1), "phase_taps")
    await bench.read_all()
    bench.check_outputs()


@cocotb.test()
async def test_phase_take_and_cancel(dut):
    """A take copies the pending phase into CFG, a cancel leaves CFG's phase as it was."""
    bench = await switch_bench(dut, stop_delay=(40, 80))
    model = bench.model
    env = bench.env
    await bench.set_taps({c: 24 for c in range(8)})
    await bench.run_stream(4, phase_config(bench, 1, interp=3, decim=4, coef_set=1))
    await bench.run_stream(6, phase_config(bench, 2, rate=1, interp=1, decim=3, coef_set=2))
    await bench.step_frames(2)

    # Taken: CFG gets the phase with the other switched fields
    await bench.set_pending(4, PendingConfig(rate=0, interp=1, decim=6, coef_set=3, phase=5,
                                             gain=0x1F00F))
    await bench.arm(4, env.frame_now + 3, expect=True)
    assert await bench.take(4)
    assert model.cfg[4].phase == 5
    await bench.status_reads(4)

    # A second switch back to phase 0
    await bench.set_pending(4, PendingConfig(rate=0, interp=3, decim=4, coef_set=1, phase=0))
    await bench.arm(4, env.frame_now + 3, expect=True)
    assert await bench.take(4)
    assert model.cfg[4].phase == 0
    await bench.status_reads(4)

    # Cancelled by the write that clears ENABLE
    await bench.set_pending(6, PendingConfig(rate=1, interp=1, decim=5, coef_set=2, phase=4))
    await bench.arm(6, env.frame_now + 3, expect=True)
    await bench.checked_write(m.stream_addr(6, m.ENABLE), 0, expect=True)
    assert model.switch_cancelled[6] and model.cfg[6].phase == 2
    assert not await bench.take(6)
    await bench.status_reads(6)
    bench.check_outputs()

    # Cancelled by an arm-missed stop
    await bench.set_pending(4, PendingConfig(rate=0, interp=3, decim=4, coef_set=1, phase=3))
    await bench.arm(4, env.frame_now + 3, expect=True)
    await bench.pulse_events(radio_bits(4, "arm_missed"))
    model.radio_event(4, arm_missed=True)
    await bench.cycles(3)
    assert model.switch_cancelled[4] and model.cfg[4].phase == 0
    assert not await bench.take(4)
    await bench.settle()
    await bench.status_reads(4)
    await bench.read_all()
    bench.check_outputs()


@cocotb.test()
async def test_phase_full_engine(dut):
    """A switch of the phase alone is allowed on a full engine, as its block rates do not change."""
    bench = await switch_bench(dut)
    model = bench.model
    env = bench.env
    await bench.set_taps({c: 40 + c for c in range(8)})

    # Eight streams at 3/2 from 122.88 Msps fill the engine
    for s in range(m.NUM_STREAMS):
        await bench.run_stream(s, phase_config(bench, s % 2, interp=3, decim=2, coef_set=s))
    await bench.step_frames(2)
    assert model.running_load() == m.RATE_BUDGET

    def phase_only(stream, phase):
        cfg = model.cfg[stream]
        return PendingConfig(rate=cfg.rate, interp=cfg.interp, decim=cfg.decim,
                             coef_set=cfg.coef_set, phase=phase, gain=cfg.gain)

    # Two at once, then taken
    await bench.set_pending(0, phase_only(0, 1))
    await bench.arm(0, env.frame_now + 4, expect=True)
    await bench.set_pending(5, phase_only(5, 0))
    await bench.arm(5, env.frame_now + 6, expect=True)
    await bench.set_pending(3, phase_only(3, 0))
    await bench.arm(3, env.frame_now + 5, expect=True)
    for s in (0, 3, 5):
        assert await bench.take(s)
    assert [model.cfg[s].phase for s in (0, 3, 5)] == [1, 0, 0]

    # The phase with the coefficient set, and a phase at M still refused
    pending = phase_only(6, 1)
    pending.coef_set = 7
    await bench.set_pending(6, pending)
    await bench.arm(6, env.frame_now + 4, expect=True)
    assert await bench.take(6)
    await bench.set_pending(1, phase_only(1, 2))
    await refused_unchanged(bench, 1, lambda: bench.arm(1, env.frame_now + 4, reason="phase"))

    # A faster switch still meets the budget
    await bench.set_pending(2, PendingConfig(rate=0, interp=1, decim=1, coef_set=2, phase=0))
    await refused_unchanged(bench, 2, lambda: bench.arm(2, env.frame_now + 4, reason="budget"))
    await bench.read_all()
    bench.check_outputs()
