import random
import sys

# Heavy imports with cocotb's assertion rewriting off, as in test_top.
_rewriters = [hook for hook in sys.meta_path if type(hook).__name__ == "AssertionRewritingHook"]
for _hook in _rewriters:
    sys.meta_path.remove(_hook)
import scapy.all  # noqa: E402, F401
import scipy.signal  # noqa: E402, F401
sys.meta_path[:0] = _rewriters

import cocotb  # noqa: E402
from cocotb.triggers import Timer  # noqa: E402

import regs  # noqa: E402
from ecpri import PACK_16, RX_ACCEPTED, RX_NO_CELL  # noqa: E402
from mac import BeatDriver  # noqa: E402
from playout import StreamConfig  # noqa: E402
from resampler import D_ALIGN  # noqa: E402
from stimulus import (EARLY, LATE, US, StreamPlan, build_messages, compare_outputs, counter_faults,  # noqa: E402
                      packet_of, program_stream, read_stream_counters)
from test_top import P, bring_up, log_model, report, schedule_plan  # noqa: E402

IRQ_ALL = 0x3F
NAMES = {regs.IRQ_RADIO_RESET: "RADIO_RESET", regs.IRQ_ALIGN_ERROR: "ALIGN_ERROR", regs.IRQ_ARM_MISSED: "ARM_MISSED",
         regs.IRQ_NO_CELL: "NO_CELL", regs.IRQ_SATURATION: "SATURATION", regs.IRQ_LAST_GUARD: "LAST_GUARD"}
STATUS_ALIGN_ERROR = 1 << 1
STATUS_ARM_MISSED = 1 << 2


class IrqChecker:
    """Keeps the IRQ_STATUS the test expects and checks it, IRQ_ENABLE and irq_o together."""

    def __init__(self, env, faults):
        self.env = env
        self.faults = faults
        self.status = 0
        self.enable = 0

    async def check(self, where):
        env = self.env
        await env.clocks(4)
        status = await env.read(regs.IRQ_STATUS)
        enable = await env.read(regs.IRQ_ENABLE)
        line = str(env.dut.irq_o.value)
        if status != self.status:
            self.faults.append(f"{where}: IRQ_STATUS {status:#04x}, expected {self.status:#04x}")
        if enable != self.enable:
            self.faults.append(f"{where}: IRQ_ENABLE {enable:#04x}, expected {self.enable:#04x}")
        want = "1" if status & enable else "0"
        if line != want:
            self.faults.append(f"{where}: irq_o {line} with IRQ_STATUS {status:#04x} and IRQ_ENABLE {enable:#04x}")

    async def set_enable(self, value, where):
        self.enable = value
        await self.env.write(regs.IRQ_ENABLE, value)
        await self.check(where)

    async def clear(self, bits, where):
        self.status &= ~bits
        await self.env.write(regs.IRQ_STATUS, bits)
        await self.check(where)

    async def cycle_through(self, bit, where):
        """A bit raised while masked: W1C of the other bits leaves it, enabling it raises irq_o, W1C clears it."""
        name = NAMES[bit]
        self.status |= bit
        await self.check(f"{where}, {name} raised while masked")
        await self.clear(IRQ_ALL & ~bit & ~self.status, f"{where}, W1C of the clear bits")
        await self.set_enable(self.enable | bit, f"{where}, {name} enabled")
        await self.env.write(regs.IRQ_STATUS, 0)
        await self.check(f"{where}, W1C of nothing")
        await self.clear(bit, f"{where}, {name} cleared")

    async def wait_rise(self, until_cycle, step_ns=20):
        """Radio cycle at which irq_o was first seen high, or None by until_cycle."""
        env = self.env
        while env.radio_cycle() < until_cycle:
            if str(env.dut.irq_o.value) == "1":
                return env.radio_cycle()
            await Timer(step_ns, "ns")
        return None


async def wait_stopped(env, mask, faults, where):
    for _ in range(100):
        if await env.read(regs.STREAM_STOPPED) & mask == mask:
            return
        await Timer(200, "ns")
    faults.append(f"{where}: streams {mask:#04x} not stopped within 20 us")


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_interrupts(dut):
    """Every interrupt cause raised while masked and while enabled, then seen on irq_o and cleared."""
    env, first, faults = await bring_up(dut)
    irq = IrqChecker(env, faults)
    rng = random.Random(31)
    arm = await env.frame_now() + 2

    # A tap of almost 1.0 and a gain of almost 2.0 double every input, so inputs above 16,384 saturate.
    await env.set_coefficients(0, [0x1FFFF])
    cfg = StreamConfig(rate=0, packing=PACK_16, L=1, M=1, coef_set=0, early=EARLY, late=LATE, ta=400, arm=arm,
                       gain=0x3FFFF)
    plan = StreamPlan(0, cfg, 0, 0x0C00, 3, 240, amplitude=12000)
    await program_stream(env, plan)
    await irq.check("after reset")

    messages = build_messages(plan, [arm, arm + 1], rng, P)
    loud = {3, 19}
    for seq in loud:
        message = messages[seq]
        message.samples = [(rng.choice([-1, 1]) * rng.randint(20000, 32767), rng.randint(-32768, 32767))
                           for _ in range(message.count)]
    cocotb.start_soon(env.send_at(schedule_plan(plan, messages, first, P, rng, lead=int(40 * US))))

    def strobe_cycle(frame, sample):
        return first + frame * P + cfg.ta + D_ALIGN + 4 * sample

    # saturation while masked
    await env.wait_radio(strobe_cycle(arm, 4 * 240) + 100)
    await irq.cycle_through(regs.IRQ_SATURATION, "saturation")

    # every arrival is classed here, and no zero fill has begun
    await env.wait_radio(first + arm * P + 8000)
    settled = await read_stream_counters(env, 0)

    # saturation while enabled
    sat_rise = await irq.wait_rise(strobe_cycle(arm + 1, 6 * 240) + 100)
    if sat_rise is None:
        faults.append("irq_o did not rise on a saturation with SATURATION enabled")
    await env.wait_radio(strobe_cycle(arm + 1, 6 * 240) + 100)
    irq.status |= regs.IRQ_SATURATION
    await irq.check("saturation while enabled")
    await irq.clear(regs.IRQ_SATURATION, "second saturation cleared")
    await irq.set_enable(0, "all masked")

    # early pulse half way through frame arm + 2: alignment error and last-guard zeros
    await env.wait_radio(first + (arm + 2) * P + 100)
    env.timing.stop()
    early = first + (arm + 2) * P + P // 2
    env.timing.start(early, P)
    await env.wait_radio(early + int(0.8 * P))
    irq.status |= regs.IRQ_LAST_GUARD
    await irq.cycle_through(regs.IRQ_ALIGN_ERROR, "early pulse")
    status = await env.read(regs.stream_reg(0, regs.STREAM_STATUS))
    if status != STATUS_ALIGN_ERROR:
        faults.append(f"stream 0 STATUS {status:#x} after an early pulse, expected {STATUS_ALIGN_ERROR:#x}")
    await env.write(regs.stream_reg(0, regs.STREAM_STATUS), STATUS_ALIGN_ERROR)
    status = await env.read(regs.stream_reg(0, regs.STREAM_STATUS))
    if status != 0:
        faults.append(f"stream 0 STATUS {status:#x} after its ALIGN_ERROR was cleared")
    irq.status &= ~regs.IRQ_LAST_GUARD
    await irq.cycle_through(regs.IRQ_LAST_GUARD, "early pulse")
    guard_zeros = (await env.stream_counters(0))[9]

    # late pulse with ALIGN_ERROR enabled
    await irq.set_enable(regs.IRQ_ALIGN_ERROR | regs.IRQ_LAST_GUARD, "before the late pulse")
    env.timing.stop()
    late = early + P + P // 3
    env.timing.start(late, P)
    align_rise = await irq.wait_rise(late + cfg.ta + D_ALIGN + 200)
    if align_rise is None or align_rise < early + P - 100:
        faults.append(f"irq_o rose at cycle {align_rise} on a late pulse, expected between {early + P - 100} and "
                      f"{late + cfg.ta + D_ALIGN + 200}")
    await env.wait_radio(late + P // 2)
    irq.status |= regs.IRQ_ALIGN_ERROR
    await irq.check("late pulse")
    await irq.clear(regs.IRQ_ALIGN_ERROR, "late pulse cleared")
    await irq.set_enable(0, "all masked")
    await env.write(regs.stream_reg(0, regs.STREAM_STATUS), STATUS_ALIGN_ERROR)

    # counters and outputs against the model, then stop the stream
    await env.wait_radio(late + P + cfg.ta + D_ALIGN + 100)
    model = env.model()
    faults += model.warnings
    faults += compare_outputs(env, model, 0, 2)
    # from the early frame's first strobe to the late frame's last, every strobe on the model's cycle, and
    # zeros throughout because no data was sent for these frames
    n_out = cfg.n_out(P)
    low, high = early + cfg.ta + D_ALIGN, late + cfg.ta + D_ALIGN + 4 * (n_out - 1)
    expected = [s for s in model.outputs(0, 6) if s.cycle is not None and low <= s.cycle <= high]
    seen = [s for s in env.duc.samples[0] if low <= s[0] <= high]
    if [s[0] for s in seen] != [s.cycle for s in expected] or any(s[1:] != (0, 0) for s in seen):
        differ = next((k for k, (a, b) in enumerate(zip(seen, expected)) if a != (b.cycle, b.i, b.q)),
                      min(len(seen), len(expected)))
        faults.append(f"stream 0: {len(seen)} strobes from the early pulse ({early}) to the end of the late "
                      f"one's frame ({late}), expected {len(expected)} zeros on the model's cycles; first "
                      f"difference at strobe {differ}: seen {seen[differ:differ + 1]}, expected "
                      f"{expected[differ:differ + 1]}")
    guard_span = sum(1 for s in model.outputs(0, 6) if getattr(s, "guard_allowed", False))
    if early not in env.timing.pulses or late not in env.timing.pulses:
        faults.append(f"pulses {env.timing.pulses[-4:]} do not hold the early and late pulse")
    log_model(model)
    values, begin, end = settled
    faults += counter_faults(model, 0, values, begin, end)
    counters = await env.stream_counters(0)
    want = model.stream_counters(0)
    for c in (0, 1, 2, 3, 4, 5, 6, 8, 10):
        if counters[c] != want[c]:
            faults.append(f"stream 0 counter {c}: read {counters[c]}, expected {want[c]}")
    if counters[10] == 0:
        faults.append("stream 0 counted no saturation")
    if counters[11] != 2:
        faults.append(f"stream 0: {counters[11]} alignment errors after one early and one late pulse")
    if guard_zeros == 0 or counters[9] != guard_zeros:
        faults.append(f"stream 0: {guard_zeros} last-guard zeros after the early pulse, {counters[9]} after the "
                      "late one")
    cocotb.log.info(f"stream 0: {guard_zeros} last-guard zeros after the early pulse, {guard_span} strobes "
                    "where the model allows them")
    if guard_span and guard_zeros > guard_span:
        faults.append(f"stream 0: {guard_zeros} last-guard zeros, the model allows at most {guard_span}")
    saturations = [c for c in model.saturations[0] if c is not None and c > first + (arm + 1) * P]
    if sat_rise is not None and saturations and not saturations[0] <= sat_rise <= saturations[0] + 256:
        faults.append(f"irq_o rose at cycle {sat_rise}, first saturated strobe of the frame at {saturations[0]}")
    await env.stop(0)
    await wait_stopped(env, 0x01, faults, "stop of stream 0")
    trailing = [s for s in env.duc.samples[0] if s[0] > env.stops[0] + 9]
    if trailing:
        faults.append(f"stream 0: {len(trailing)} strobes more than 8 cycles after the stop write, first {trailing[0]}")
    if await env.read(regs.FREE_CELLS) != regs.NUM_CELLS:
        faults.append("FREE_CELLS not back to 8,192 after stream 0 stopped")

    # arm missed: the arm frame's pulse and the one before it come in two cycles running, so the enable
    # reaches the radio side after the arm pulse has passed
    cfg1 = StreamConfig(**{**cfg.__dict__, "gain": 0x20000})
    missed = False
    armed = False
    lead_cycles = 1
    for attempt in range(8):
        pulse = env.timing.next_pulse(env.radio_cycle())
        await env.wait_radio(pulse + 100)
        now = await env.frame_now()
        await env.configure(1, StreamConfig(**{**cfg1.__dict__, "arm": (now + 2) & 0xFFFF}))
        env.timing.stop()
        double = env.radio_cycle() + 60
        env.timing.start(double, 1, count=2)
        await env.wait_radio(double - lead_cycles)
        refused = await env.try_write(regs.stream_reg(1, regs.ENABLE), 1)
        await env.wait_radio(double + 3)
        env.timing.start(double + 1 + P, P)
        await env.wait_radio(double + 400)
        status = await env.read(regs.stream_reg(1, regs.STREAM_STATUS))
        cocotb.log.info(f"arm-missed attempt {attempt}: enable {lead_cycles} cycles ahead of the pulses, "
                        f"{'refused' if refused else 'accepted'}, stream 1 STATUS {status:#x}")
        if status & STATUS_ARM_MISSED:
            missed = True
            break
        if refused:
            lead_cycles += 1
        else:
            lead_cycles -= 1
            armed = True
            await env.stop(1)
            await wait_stopped(env, 0x02, faults, "stop of stream 1")
    if not missed:
        faults.append("no enable attempt missed its arm frame")
    else:
        await wait_stopped(env, 0x02, faults, "arm missed")
        status = await env.read(regs.stream_reg(1, regs.STREAM_STATUS))
        if status != STATUS_ARM_MISSED | 1:
            faults.append(f"stream 1 STATUS {status:#x} after a missed arm frame, expected stopped and ARM_MISSED")
        await irq.cycle_through(regs.IRQ_ARM_MISSED, "arm missed")
        await env.write(regs.stream_reg(1, regs.STREAM_STATUS), STATUS_ARM_MISSED)
        status = await env.read(regs.stream_reg(1, regs.STREAM_STATUS))
        if status != 1:
            faults.append(f"stream 1 STATUS {status:#x} after ARM_MISSED was cleared")
    for s in range(2 if armed else 1, 8):
        if env.duc.samples[s]:
            faults.append(f"stream {s} strobed")

    # radio reset, first masked, then enabled
    env.timing.stop()
    await env.reset_radio(12)
    await env.clocks(100)
    await irq.cycle_through(regs.IRQ_RADIO_RESET, "radio reset")
    await irq.set_enable(regs.IRQ_RADIO_RESET, "before the second radio reset")
    env.dut.rst_radio_ni.value = 0
    reset_at = env.radio_cycle()
    rise = await irq.wait_rise(reset_at + 200, step_ns=2)
    await env.clocks(12, radio=True)
    env.dut.rst_radio_ni.value = 1
    if rise is None:
        faults.append("irq_o did not rise within 200 cycles of a radio reset with RADIO_RESET enabled")
    await env.clocks(100)
    irq.status |= regs.IRQ_RADIO_RESET
    await irq.check("second radio reset")
    await irq.clear(regs.IRQ_RADIO_RESET, "second radio reset cleared")
    report(env, faults)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_no_cell_interrupt(dut):
    """Both ports at one beat per cycle run the buffer dry with NO_CELL masked; the stops give every cell back."""
    samples = 369
    period = 16 * samples * 4
    env, first, faults = await bring_up(dut, period)
    irq = IrqChecker(env, faults)
    rng = random.Random(37)
    arm = await env.frame_now() + 2
    await env.set_coefficients(0, [1 << 16])
    plans = []
    for stream in range(8):
        cfg = StreamConfig(rate=2, packing=PACK_16, L=1, M=1, coef_set=0, early=1_000_000, late=LATE, ta=200,
                           arm=arm)
        plans.append(StreamPlan(stream, cfg, stream % 2, 0x0D00 + stream, 15 - stream, samples))
    for plan in plans:
        await program_stream(env, plan)
    await env.write(regs.HIGH_WATER, 0)
    await irq.check("before the burst")

    # 48 messages of 1,500 bytes per stream need more than 8,192 cells. The one sent first anchors the
    # window 20 below it, so every other one lies inside.
    frames = list(range(arm, arm + 12))
    order = list(range(20, 48)) + list(range(20))
    messages = {plan.stream: build_messages(plan, frames, rng, period)[:48] for plan in plans}
    drivers = [BeatDriver(dut, port, dut.clk_pkt_i) for port in range(2)]
    for seq in order:
        for plan in plans:
            drivers[plan.port].send(bytes(packet_of(plan, messages[plan.stream][seq])))
    while any(driver.busy for driver in drivers):
        await env.clocks(64)
    await env.clocks(500)
    if env.radio_cycle() > first + arm * period - LATE:
        faults.append("the burst ran into the gate of the arm frame")

    irq.status |= regs.IRQ_NO_CELL
    await irq.cycle_through(regs.IRQ_NO_CELL, "buffer dry")
    peak = await env.read(regs.HIGH_WATER)
    free = await env.read(regs.FREE_CELLS)
    cocotb.log.info(f"after the burst: HIGH_WATER {peak}, FREE_CELLS {free}")
    if peak != regs.NUM_CELLS:
        faults.append(f"HIGH_WATER {peak} after the buffer ran dry")

    # nothing moves until the gates, so a write sets the mark to the cells in use now
    await env.write(regs.HIGH_WATER, 0x1234)
    mark = await env.read(regs.HIGH_WATER)
    if mark != regs.NUM_CELLS - free or await env.read(regs.FREE_CELLS) != free:
        faults.append(f"HIGH_WATER {mark} after a write with {free} cells free")

    model = env.model()
    faults += model.warnings
    accepted = 0
    for port in range(2):
        values = await env.port_counters(port)
        expected = model.port_counters(port)[:7]
        accepted += values[RX_ACCEPTED]
        cocotb.log.info(f"port {port}: outcomes {values}")
        if values[RX_ACCEPTED] + values[RX_NO_CELL] != expected[RX_ACCEPTED] or values[RX_NO_CELL] == 0:
            faults.append(f"port {port}: outcomes {values}, {expected[RX_ACCEPTED]} messages sent")
        if [values[c] for c in (1, 2, 3, 4, 6)] != [expected[c] for c in (1, 2, 3, 4, 6)]:
            faults.append(f"port {port}: outcomes {values}, model {expected}")

    # every accepted message is on time and is discarded by the stop, before any position is decided
    for plan in plans:
        await env.stop(plan.stream)
    await wait_stopped(env, 0xFF, faults, "stops after the burst")
    if env.radio_cycle() > first + arm * period - LATE:
        faults.append("the stops ran into the gate of the arm frame")
    stored = 0
    for plan in plans:
        values = await env.stream_counters(plan.stream)
        stored += values[0]
        if values[1:8] != [0] * 7 or values[9:] != [0] * 3 or values[8] != values[0]:
            faults.append(f"stream {plan.stream} counters {values}: expected only on time, each discarded by the "
                          "stop")
    if stored != accepted:
        faults.append(f"{stored} messages on time, {accepted} accepted")
    free = await env.read(regs.FREE_CELLS)
    if free != regs.NUM_CELLS:
        faults.append(f"FREE_CELLS {free} after the stops")
    await env.write(regs.HIGH_WATER, 0)
    mark = await env.read(regs.HIGH_WATER)
    if mark != 0:
        faults.append(f"HIGH_WATER {mark} after a write with every cell free")
    report(env, faults)
