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
from cocotb.triggers import Timer  # noqa: E402

import regs  # noqa: E402
from bby_model import INJECT_DONE, INJECT_EITHER, INJECT_MISSED  # noqa: E402
from ecc import Injection, inject_refused  # noqa: E402
from ecpri import PACK_16, PACK_BFP9, PACK_BFP12, RX_NOT_ECPRI, IqMessage  # noqa: E402
from frames import iq_packet, other_packet  # noqa: E402
from playout import GATE_GUARD, STOP_TIME, StreamConfig  # noqa: E402
from resampler import D_ALIGN  # noqa: E402
from stimulus import (StreamPlan, air, build_messages, check_port_counters, compare_outputs,  # noqa: E402
                      counter_faults, packet_of, program_stream, read_stream_counters)
from test_top import bring_up, log_model, report  # noqa: E402

P = 6720
EARLY = 12288
LATE = 3072
TA = 300
LEAD = 7000
JITTER = 300
# one tap of 0.5 and a gain of almost 2.0 pass every input through unchanged
TAP = 0x10000
GAIN = 0x3FFFF
SETTLE_US = 20


@dataclass
class Shot:
    cell: int
    word: int
    bit_a: int
    bit_b: int = None
    # the target is a frame that is not eCPRI, sent ahead of the message
    foreign: bool = False
    # a frame that is not eCPRI goes out on the other port after the write
    decoy: bool = False
    # try to withdraw once the frame has started
    withdraw: bool = False


def plain_config(packing, arm):
    return StreamConfig(rate=0, packing=packing, L=1, M=1, coef_set=0, early=EARLY, late=LATE, ta=TA, arm=arm,
                        gain=GAIN)


class Injector:
    """Arms ECC_INJECT for one frame at a time and records what ECC_STATUS said about it."""

    def __init__(self, env, faults):
        self.env = env
        self.faults = faults
        self.injections = []
        self.statuses = []

    async def idle(self, port):
        mac = self.env.macs[port]
        while mac.active or not mac.queue.empty() or not mac.stream.empty():
            await self.env.clocks(4)
        await self.env.clocks(4)

    async def fire(self, port, shot, packet, where):
        env = self.env
        injection = Injection(port, 0, shot.cell, shot.word, shot.bit_a, shot.bit_b)
        value = injection.register()
        await self.idle(port)
        if shot.decoy:
            await self.idle(1 - port)
        await env.write(regs.ECC_INJECT, value)
        injection.after = env.radio_cycle()
        seen = await env.read(regs.ECC_INJECT)
        if seen != value:
            self.faults.append(f"{where}: ECC_INJECT reads {seen:#010x} after arming {value:#010x}")
        self.injections.append(injection)

        if shot.decoy:
            env.send(1 - port, other_packet(90, seed=len(self.injections)))
        beats = env.mac_monitor.beats[port]
        env.send(port, other_packet(120, seed=port) if shot.foreign else packet)
        if shot.withdraw:
            while env.mac_monitor.beats[port] == beats:
                await env.clocks(1)
            refused = await env.try_write(regs.ECC_INJECT, value & ~regs.ECC_INJECT_ARM)
            seen = await env.read(regs.ECC_INJECT)
            if refused or seen != value:
                self.faults.append(f"{where}: a write of ARM = 0 after the frame started was "
                                   f"{'refused' if refused else 'taken'} and ECC_INJECT reads {seen:#010x}, "
                                   f"expected {value:#010x}")
        await self.settle(where)
        if shot.foreign:
            env.send(port, packet)

    async def settle(self, where):
        env = self.env
        for _ in range(200):
            if not await env.read(regs.ECC_INJECT) & regs.ECC_INJECT_ARM:
                break
            await Timer(100, "ns")
        else:
            self.faults.append(f"{where}: ARM still set {SETTLE_US} us after the frame was sent")
        status = await env.read(regs.ECC_STATUS)
        self.statuses.append((where, status))
        if status:
            await env.write(regs.ECC_STATUS, status)
            left = await env.read(regs.ECC_STATUS)
            if left:
                self.faults.append(f"{where}: ECC_STATUS {left:#x} after writing {status:#x} to clear it")

    def check(self, model):
        expected = {INJECT_DONE: {regs.ECC_INJECTED}, INJECT_MISSED: {regs.ECC_MISSED},
                    INJECT_EITHER: {regs.ECC_INJECTED, regs.ECC_MISSED}}
        outcomes = dict((id(injection), outcome) for injection, outcome in model.inject_outcomes)
        faults = []
        for injection, (where, status) in zip(self.injections, self.statuses):
            outcome = outcomes.get(id(injection))
            if outcome is None or status not in expected[outcome]:
                faults.append(f"{where}: ECC_STATUS {status:#x}, the model expects {outcome}")
        return faults


def model_with(env, injections, until=None):
    model = env.model(until=until)
    for injection in injections:
        model.injections.append(injection)
    model.warnings = []
    return model.run(model.until)


async def run_schedule(items):
    """Items are (radio cycle, order, coroutine function), run one after another so APB accesses never overlap."""
    for _, _, action in sorted(items, key=lambda item: item[:2]):
        await action()


def at(env, cycle, action):
    async def timed():
        await env.wait_radio(cycle)
        await action()
    return timed


async def _send(env, port, packet):
    env.send(port, packet)


async def ecc_counts(env):
    return await env.read_counter(regs.CORRECTED), await env.read_counter(regs.UNCORRECTABLE)


async def zeroed_count(env, stream):
    return await env.read_counter(regs.stream_counter(stream, regs.ECC_ZEROED))


def bound_faults(what, value, low, high):
    if not low <= value <= high:
        return [f"{what}: read {value}, expected {low if low == high else f'{low} to {high}'}"]
    return []


async def check_ecc_counters(env, model, streams, where, exact=True):
    """CORRECTED, UNCORRECTABLE and each stream's ECC_ZEROED against the model's bounds at the time of reading."""
    faults = []
    start = env.radio_cycle()
    corrected, uncorrectable = await ecc_counts(env)
    zeroed = {s: await zeroed_count(env, s) for s in streams}
    end = env.radio_cycle()
    early, late = model.ecc_count_bounds(start), model.ecc_count_bounds(end)
    for name, value, low, high in (("CORRECTED", corrected, early[0][0], late[0][1]),
                                   ("UNCORRECTABLE", uncorrectable, early[1][0], late[1][1])):
        if exact and low != high:
            faults.append(f"{where}: {name} may move while it is read ({low} to {high})")
        faults += bound_faults(f"{where}: {name}", value, low, high)
    for s in streams:
        low, high = model.ecc_zeroed_bounds(s, start)[0], model.ecc_zeroed_bounds(s, end)[1]
        if exact and low != high:
            faults.append(f"{where}: ECC_ZEROED of stream {s} may move while it is read ({low} to {high})")
        faults += bound_faults(f"{where}: stream {s} ECC_ZEROED", zeroed[s], low, high)
    cocotb.log.info(f"{where}: CORRECTED {corrected}, UNCORRECTABLE {uncorrectable}, ECC_ZEROED {zeroed}")
    return faults


def log_faults(where, value, allowed):
    masked = value & ~regs.ECC_LOG_CELL
    if value >> 24 & 0x7F:
        return [f"{where}: ECC_LOG {value:#010x} has reserved bits set"]
    if masked not in allowed:
        return [f"{where}: ECC_LOG {value:#010x}, expected one of {[f'{v:#010x}' for v in sorted(allowed)]} "
                "(cell bits aside)"]
    if not value & regs.ECC_LOG_VALID and value:
        return [f"{where}: ECC_LOG {value:#010x} holds fields without VALID"]
    return []


async def ecc_read_faults(env, model, streams, where, exact=True, since=None, now=True):
    """The ECC counters and ECC_LOG against the model. The log is judged at the cycle after its read, or with
    now False at the end of the model's run. Returns the faults and the log read."""
    faults = await check_ecc_counters(env, model, streams, where, exact)
    log = await env.read(regs.ECC_LOG)
    faults += log_faults(where, log, model.ecc_log(since=since, t=env.radio_cycle() if now else None))
    return faults, log


async def check_irq(env, faults, status, enable, where):
    await env.clocks(4)
    seen = await env.read(regs.IRQ_STATUS)
    line = str(env.dut.irq_o.value)
    if seen != status:
        faults.append(f"{where}: IRQ_STATUS {seen:#04x}, expected {status:#04x}")
    want = "1" if seen & enable else "0"
    if line != want:
        faults.append(f"{where}: irq_o {line} with IRQ_STATUS {seen:#04x} and IRQ_ENABLE {enable:#04x}")


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_ecc_registers(dut):
    """ID, reset values, the refusals of ECC_INJECT, a withdrawal, and a miss on a frame that is not eCPRI."""
    env, first, faults = await bring_up(dut, P)
    if await env.read(regs.ID) != regs.ID_VALUE:
        faults.append(f"ID does not read {regs.ID_VALUE:#010x}")
    for name, addr in (("ECC_LOG", regs.ECC_LOG), ("ECC_INJECT", regs.ECC_INJECT), ("ECC_STATUS", regs.ECC_STATUS)):
        value = await env.read(addr)
        if value:
            faults.append(f"{name} reads {value:#x} after reset")
    counts = await ecc_counts(env) + (await zeroed_count(env, 5),)
    if counts != (0, 0, 0):
        faults.append(f"CORRECTED, UNCORRECTABLE and ECC_ZEROED of stream 5 read {counts} after reset")
    await env.write(regs.CORRECTED, 1, refused=True)
    await env.write(regs.UNCORRECTABLE + 4, 1, refused=True)

    # writes to an empty log
    for value in (0x7FFFFFFF, regs.ECC_LOG_VALID):
        await env.write(regs.ECC_LOG, value)
        seen = await env.read(regs.ECC_LOG)
        if seen:
            faults.append(f"ECC_LOG reads {seen:#x} after a write of {value:#x} to the empty log")

    # refusals while disarmed, then an accepted write at every limit
    held = 0
    bad = [1 << 31 | 137, 1 << 31 | 255, 1 << 31 | 24 << 19 | 5, 1 << 31 | 31 << 19 | 5,
           1 << 31 | 1 << 16 | 137 << 8 | 5, 1 << 31 | 1 << 16 | 9 << 8 | 9, 1 << 31 | 1 << 16 | 255 << 8 | 136]
    for value in bad:
        assert inject_refused(value, False)
        await env.write(regs.ECC_INJECT, value, refused=True)
        seen = await env.read(regs.ECC_INJECT)
        if seen != held:
            faults.append(f"ECC_INJECT reads {seen:#x} after a refused write of {value:#x}")
    edge = 1 << 31 | 1 << 24 | 23 << 19 | 3 << 17 | 200 << 8 | 136
    await env.write(regs.ECC_INJECT, edge | 0x3F << 25)
    seen = await env.read(regs.ECC_INJECT)
    if seen != edge:
        faults.append(f"ECC_INJECT reads {seen:#x} after arming {edge:#x} with reserved bits set")

    # armed: every ARM = 1 write is refused, and ARM = 0 withdraws
    for value in (1 << 31 | 1 << 24, 1 << 31 | 1 << 16 | 2 << 8 | 1):
        assert inject_refused(value, True)
        await env.write(regs.ECC_INJECT, value, refused=True)
        seen = await env.read(regs.ECC_INJECT)
        if seen != edge:
            faults.append(f"ECC_INJECT reads {seen:#x} after a write of {value:#x} while armed")
    withdrawn = 1 << 24 | 2 << 19 | 1 << 17 | 1 << 16 | 4 << 8 | 3
    await env.write(regs.ECC_INJECT, withdrawn)
    seen = await env.read(regs.ECC_INJECT)
    if seen != withdrawn:
        faults.append(f"ECC_INJECT reads {seen:#x} after a withdrawal that wrote {withdrawn:#x}")

    # a withdrawn injection leaves the next frame alone
    env.send(1, other_packet(100, seed=1))
    await env.drain()
    status = await env.read(regs.ECC_STATUS)
    if status:
        faults.append(f"ECC_STATUS {status:#x} after a frame that followed a withdrawal")

    # an armed injection misses a frame that is not eCPRI; port 0 traffic first leaves it armed
    armed = 1 << 31 | 1 << 24 | 1 << 17 | 2
    await env.write(regs.ECC_INJECT, armed)
    env.send(0, other_packet(200, seed=2))
    await env.drain()
    seen = await env.read(regs.ECC_INJECT)
    if seen != armed:
        faults.append(f"ECC_INJECT reads {seen:#x} after a frame on the other port, expected {armed:#x}")
    env.send(1, other_packet(80, seed=3))
    await env.drain()
    status = await env.read(regs.ECC_STATUS)
    seen = await env.read(regs.ECC_INJECT)
    if status != regs.ECC_MISSED or seen != armed & ~regs.ECC_INJECT_ARM:
        faults.append(f"after a frame that is not eCPRI: ECC_STATUS {status:#x} and ECC_INJECT {seen:#x}, expected "
                      f"{regs.ECC_MISSED:#x} and {armed & ~regs.ECC_INJECT_ARM:#x}")

    # a frame the parser drops may end either way, and nothing is read
    await env.write(regs.ECC_STATUS, regs.ECC_INJECTED | regs.ECC_MISSED)
    armed = 1 << 31 | 1 << 17 | 1 << 16 | 9 << 8 | 8
    await env.write(regs.ECC_INJECT, armed)
    await env.clocks(8)
    env.send(0, iq_packet(IqMessage(0x0EEE, 1, 0, 0, 40, PACK_16, [(k, -k) for k in range(40)])))
    await env.drain()
    status = await env.read(regs.ECC_STATUS)
    if status not in (regs.ECC_INJECTED, regs.ECC_MISSED):
        faults.append(f"ECC_STATUS {status:#x} after an injection into a frame of an unknown eAxC")
    await env.write(regs.ECC_STATUS, status)

    # ECC_STATUS clears only the bits written as 1
    await env.write(regs.ECC_INJECT, 1 << 31 | 1 << 24 | 1 << 17 | 2)
    env.send(1, other_packet(80, seed=4))
    await env.drain()
    await env.write(regs.ECC_STATUS, regs.ECC_INJECTED)
    if await env.read(regs.ECC_STATUS) != regs.ECC_MISSED:
        faults.append("writing INJECTED to ECC_STATUS cleared MISSED")
    await env.write(regs.ECC_STATUS, regs.ECC_MISSED)
    if await env.read(regs.ECC_STATUS) != 0:
        faults.append("ECC_STATUS not cleared by writing MISSED")

    counts = await ecc_counts(env)
    log = await env.read(regs.ECC_LOG)
    irq = await env.read(regs.IRQ_STATUS)
    if counts != (0, 0) or log or irq:
        faults.append(f"CORRECTED and UNCORRECTABLE {counts}, ECC_LOG {log:#x}, IRQ_STATUS {irq:#x} with nothing read")
    model = env.model()
    for port in range(2):
        values = await env.port_counters(port)
        if values != model.port_counters(port)[:7] or values[RX_NOT_ECPRI] == 0:
            faults.append(f"port {port} outcomes {values}, model {model.port_counters(port)[:7]}")
    report(env, faults)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_ecc_packings(dut):
    """Single and double flips into 16-bit, BFP9 and BFP12 messages on both ports, the log and both interrupts."""
    env, first, faults = await bring_up(dut, P)
    rng = random.Random(61)
    arm = await env.frame_now() + 2
    await env.set_coefficients(0, [TAP])
    plans = [StreamPlan(0, plain_config(PACK_16, arm), 0, 0x0E00, 2, 236),
             StreamPlan(1, plain_config(PACK_BFP9, arm), 1, 0x0E01, 5, 120),
             StreamPlan(2, plain_config(PACK_BFP12, arm), 0, 0x0E02, 7, 120)]
    for plan in plans:
        await program_stream(env, plan)
    injector = Injector(env, faults)

    # seq numbers count from 0 at the arm frame; frame arm + 1 goes out clean
    per_frame = {0: 8, 1: 14, 2: 14}
    shots = {
        # frame arm: the first double flip is on stream 0 at sample 0, every later one past sample 1,000
        (0, 0): Shot(2, 2, 3, 100),
        (0, 2): Shot(3, 1, 77),
        (0, 3): Shot(12, 0, 131, withdraw=True),
        (0, 5): Shot(23, 0, 1, 2),
        (0, 7): Shot(1, 3, 50, 51),
        (2, 1): Shot(1, 0, 0),
        (2, 10): Shot(0, 3, 10, 100),
        (1, 0): Shot(0, 1, 136, decoy=True),
        (1, 2): Shot(0, 0, 1, 2, foreign=True),
        (1, 9): Shot(0, 3, 128, 129),
        (1, 12): Shot(1, 0, 0, 1),
        # frame arm + 2, after the log was cleared
        (0, 16): Shot(0, 0, 128, 136),
        (2, 37): Shot(0, 2, 7, 130),
        (1, 39): Shot(4, 1, 60),
        (1, 41): Shot(4, 1, 60, 61),
    }
    items = []
    for plan in plans:
        messages = build_messages(plan, [arm, arm + 1, arm + 2], rng, P)
        assert len(messages) == 3 * per_frame[plan.stream]
        for message in messages:
            send = air(first, P, plan.cfg, message.frame, message.index) - LEAD + rng.randint(-JITTER, JITTER)
            packet = bytes(packet_of(plan, message))
            shot = shots.get((plan.stream, message.seq))
            where = f"stream {plan.stream} seq {message.seq}"
            if shot is None:
                action = (lambda port, data: lambda: _send(env, port, data))(plan.port, packet)
            else:
                action = (lambda port, s, data, w: lambda: injector.fire(port, s, data, w))(plan.port, shot, packet,
                                                                                           where)
            items.append((send, len(items), at(env, send, action)))
            if (plan.stream, message.seq) == (2, 5):
                # a second copy is a duplicate, whose cells are freed unread
                copy = (lambda data: lambda: injector.fire(0, Shot(0, 0, 1, 2), data, "stream 2 seq 5 copy"))(packet)
                items.append((send + 150, len(items), at(env, send + 150, copy)))

    # quiet time between the reads of frame arm and those of frame arm + 2
    quiet = first + (arm + 1) * P + TA + D_ALIGN + 500
    quiet_end = first + (arm + 2) * P + TA - LATE + GATE_GUARD
    cleared = {}

    async def middle():
        model = model_with(env, injector.injections)
        found, log = await ecc_read_faults(env, model, range(3), "after frame arm")
        faults.extend(found)
        await env.write(regs.ECC_LOG, log & ~regs.ECC_LOG_VALID)
        seen = await env.read(regs.ECC_LOG)
        if seen != log:
            faults.append(f"ECC_LOG reads {seen:#x} after a write without VALID, was {log:#x}")
        await env.write(regs.ECC_LOG, regs.ECC_LOG_VALID)
        cleared["at"] = env.radio_cycle()
        seen = await env.read(regs.ECC_LOG)
        if seen:
            faults.append(f"ECC_LOG reads {seen:#x} after it was cleared")

        # both causes raised while masked, then enabled one at a time and cleared
        certain, possible = model.ecc_irq(env.radio_cycle())
        if certain != possible or certain != regs.IRQ_UNCORRECTABLE | regs.IRQ_CORRECTED:
            faults.append(f"model gives IRQ bits {certain:#x} to {possible:#x} after frame arm")
        both = regs.IRQ_UNCORRECTABLE | regs.IRQ_CORRECTED
        await check_irq(env, faults, both, 0, "both raised while masked")
        await env.write(regs.IRQ_STATUS, 0x3F)
        await check_irq(env, faults, both, 0, "W1C of the other bits")
        await env.write(regs.IRQ_ENABLE, regs.IRQ_UNCORRECTABLE)
        await check_irq(env, faults, both, regs.IRQ_UNCORRECTABLE, "UNCORRECTABLE enabled")
        await env.write(regs.IRQ_STATUS, regs.IRQ_UNCORRECTABLE)
        await check_irq(env, faults, regs.IRQ_CORRECTED, regs.IRQ_UNCORRECTABLE, "UNCORRECTABLE cleared")
        await env.write(regs.IRQ_ENABLE, both)
        await check_irq(env, faults, regs.IRQ_CORRECTED, both, "CORRECTED enabled")
        await env.write(regs.IRQ_STATUS, regs.IRQ_CORRECTED)
        await check_irq(env, faults, 0, both, "CORRECTED cleared")
        if env.radio_cycle() >= quiet_end:
            faults.append(f"the checks after frame arm ran to cycle {env.radio_cycle()}, past the quiet time "
                          f"that ends at {quiet_end}")

    items.append((quiet, len(items), at(env, quiet, middle)))
    await run_schedule(items)

    # everything played out
    await env.wait_radio(first + (arm + 3) * P + TA + D_ALIGN + 200)
    model = model_with(env, injector.injections)
    faults += model.warnings
    faults += injector.check(model)
    for plan in plans:
        faults += compare_outputs(env, model, plan.stream, 3)
    log_model(model)
    faults += (await ecc_read_faults(env, model, range(3), "after frame arm + 2", since=cleared.get("at")))[0]
    await check_irq(env, faults, regs.IRQ_UNCORRECTABLE | regs.IRQ_CORRECTED,
                    regs.IRQ_UNCORRECTABLE | regs.IRQ_CORRECTED, "after frame arm + 2")
    for plan in plans:
        values, start, end = await read_stream_counters(env, plan.stream)
        faults += counter_faults(model, plan.stream, values, start, end, skip=(7,))
    faults += await check_port_counters(env, model)
    zeroed = [model.ecc_zeroed_bounds(s)[0] for s in range(3)]
    if zeroed != [8, 28, 20]:
        faults.append(f"model zeroes {zeroed} samples of streams 0 to 2, the test was built for [8, 28, 20]")
    if await env.read(regs.FREE_CELLS) != regs.NUM_CELLS:
        faults.append("FREE_CELLS not back to 8,192 after every message played out")
    report(env, faults)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_ecc_stop(dut):
    """A stop meets a message whose bad word is being read: exact totals for the messages that finished."""
    env, first, faults = await bring_up(dut, P)
    rng = random.Random(67)
    arm = await env.frame_now() + 2
    await env.set_coefficients(0, [TAP])
    plan = StreamPlan(4, plain_config(PACK_16, arm), 1, 0x0E04, 11, 236)
    await program_stream(env, plan)
    injector = Injector(env, faults)

    # seq 1 finishes; the stop comes at sample 24 of seq 3, whose bad word holds samples 96 to 99 and may or may
    # not have been read; seq 4 may be read ahead
    shots = {1: Shot(0, 0, 0, 1), 3: Shot(6, 0, 5, 6), 4: Shot(0, 0, 9)}
    messages = build_messages(plan, [arm], rng, P)
    items = []
    for message in messages:
        send = air(first, P, plan.cfg, message.frame, message.index) - LEAD
        packet = bytes(packet_of(plan, message))
        shot = shots.get(message.seq)
        if shot is None:
            action = (lambda data: lambda: _send(env, plan.port, data))(packet)
        else:
            action = (lambda s, data, w: lambda: injector.fire(plan.port, s, data, w))(shot, packet,
                                                                                       f"seq {message.seq}")
        items.append((send, len(items), at(env, send, action)))
    cut = messages[3]
    stop_at = first + arm * P + TA + D_ALIGN + 4 * (cut.index + 24)

    async def stop():
        await env.stop(4)

    items.append((stop_at, len(items), at(env, stop_at, stop)))
    await run_schedule(items)
    for _ in range(100):
        if await env.read(regs.STREAM_STOPPED) == 0xFF:
            break
        await Timer(200, "ns")
    else:
        faults.append("stream 4 not stopped within 20 us")
    # a discard by the stop may be counted up to STOP_TIME after it
    await env.wait_radio(env.stops[4] + STOP_TIME + 1024)

    model = model_with(env, injector.injections)
    faults += model.warnings
    faults += injector.check(model)
    # every strobe up to the stop carries its exact sample; the last few may or may not come
    stopped = env.stops[4]
    expected = [(s.cycle, s.i, s.q) for s in model.outputs(4, 1) if s.cycle is not None and s.cycle <= stopped + 8]
    seen = env.duc.samples[4]
    needed = sum(1 for s in expected if s[0] < stopped - 4)
    if seen != expected[:len(seen)] or len(seen) < needed:
        differ = next((k for k, (a, b) in enumerate(zip(expected, seen)) if a != b), min(len(expected), len(seen)))
        faults.append(f"stream 4: {len(seen)} strobes, {needed} expected before the stop write at {stopped}; first "
                      f"difference at strobe {differ}: seen {seen[differ:differ + 1]}, expected "
                      f"{expected[differ:differ + 1]}")
    log_model(model)
    faults += (await ecc_read_faults(env, model, [4], "after the stop", exact=False, now=False))[0]
    bounds = model.ecc_count_bounds()
    if bounds != ((0, 1), (1, 2)) or model.ecc_zeroed_bounds(4) != (4, 8):
        faults.append(f"model bounds {bounds} and {model.ecc_zeroed_bounds(4)}, the test was built for one finished "
                      "double flip, one cut and one single flip after it")
    certain, possible = model.ecc_irq()
    status = await env.read(regs.IRQ_STATUS)
    if status & certain != certain or status & ~possible:
        faults.append(f"IRQ_STATUS {status:#x}, expected {certain:#x} and at most {possible:#x}")
    # playout may hold back the messages after the cut one, so the stop discards one to three of them
    values, start, end = await read_stream_counters(env, 4)
    faults += counter_faults(model, 4, values, start, end, skip=(7, 8))
    low, high = model.stream_counter_bounds(4, end)
    faults += bound_faults("stream 4 discards", values[8], low[8], high[8])
    if await env.read(regs.FREE_CELLS) != regs.NUM_CELLS:
        faults.append("FREE_CELLS not back to 8,192 after the stop")
    report(env, faults)
