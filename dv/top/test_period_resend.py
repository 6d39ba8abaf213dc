import sys

# Heavy imports with cocotb's assertion rewriting off, as in test_top.
_rewriters = [hook for hook in sys.meta_path if type(hook).__name__ == "AssertionRewritingHook"]
for _hook in _rewriters:
    sys.meta_path.remove(_hook)
import scapy.all  # noqa: E402, F401
import scipy.signal  # noqa: E402, F401
sys.meta_path[:0] = _rewriters

import cocotb  # noqa: E402
from cocotb.triggers import RisingEdge, Timer  # noqa: E402

import regs  # noqa: E402
from ecpri import PACK_16  # noqa: E402
from env import PKT_PERIOD_PS, BbyEnv  # noqa: E402
from playout import LATE_MIN, StreamConfig  # noqa: E402
from resampler import D_ALIGN  # noqa: E402
from stimulus import compare_outputs  # noqa: E402
from test_scenarios import span_model, wait_stopped  # noqa: E402
from test_top import report  # noqa: E402

# Two short periods, both multiples of cps x M of the probe stream
PERIODS = (1536, 2048)
LAST_OFFSET = 20
STREAM = 4
TA = 100
PROBE = StreamConfig(rate=0, packing=PACK_16, L=1, M=1, coef_set=0, early=2 * LATE_MIN, late=LATE_MIN, ta=TA)
LAST_GUARD = 9
ALIGN_ERRORS = 11
STATUS_UPDATE = 1 << 1
ANSWER_LIMIT = 64
# Radio cycles in reset before the release. The two differ by 368 ps against the packet clock, so every
# completion edge is tried at two phases of the radio clock.
HOLDS = (10, 11)


async def write_across_release(env, addr, value, target, packet_too):
    """Releases rst_radio_ni (and rst_pkt_ni with it when packet_too) and drives one APB write whose first
    access cycle is sampled on packet edge `target`, edge 0 being the first one after the release. Returns
    the edge on which the write completed and whether PSLVERR came with it."""
    dut = env.dut
    edge = RisingEdge(dut.clk_pkt_i)
    setup = target - 1
    number = min(setup - 1, -1)
    env.apb_count += 1
    await edge
    while True:
        if number == setup - 1:
            dut.paddr_i.value = addr
            dut.pwdata_i.value = value
            dut.pwrite_i.value = 1
            dut.pstrb_i.value = 0xF
            dut.psel_i.value = 1
            dut.penable_i.value = 0
        elif number == setup:
            dut.penable_i.value = 1
        if number == -1:
            await Timer(PKT_PERIOD_PS // 4, "ps")
            dut.rst_radio_ni.value = 1
            if packet_too:
                dut.rst_pkt_ni.value = 1
        await edge
        number += 1
        if number > setup and dut.pready_o.value == 1:
            refused = dut.pslverr_o.value == 1
            break
        if number > setup + ANSWER_LIMIT:
            refused = None
            break
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    dut.pwrite_i.value = 0
    dut.pstrb_i.value = 0
    return number, refused


async def write_waits(env):
    """Wait cycles of a write to IRQ_ENABLE with both domains running, so that the sweep can aim its writes
    at their completion edge."""
    dut = env.dut
    edge = RisingEdge(dut.clk_pkt_i)
    env.apb_count += 1
    await edge
    dut.paddr_i.value = regs.IRQ_ENABLE
    dut.pwdata_i.value = 0
    dut.pwrite_i.value = 1
    dut.pstrb_i.value = 0xF
    dut.psel_i.value = 1
    dut.penable_i.value = 0
    await edge
    dut.penable_i.value = 1
    waits = 0
    while True:
        await edge
        if dut.pready_o.value == 1 or waits == ANSWER_LIMIT:
            break
        waits += 1
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    dut.pwrite_i.value = 0
    dut.pstrb_i.value = 0
    return waits


async def status_clear(env):
    """STATUS read until neither BUSY nor UPDATE is set. Returns the last value read."""
    for _ in range(200):
        status = await env.read(regs.STATUS)
        if status == 0:
            break
        await Timer(100, "ns")
    return status


async def probe_period(env, period, load, faults, where):
    """Pulses every `period` cycles, FRAME_NOW on the first one, then a stream with no traffic played for
    two frames: every strobe must fall on the model's cycle, so the radio side frames by `period`."""
    env.period = period
    env.duc.clear(STREAM)
    first = await env.start_pulses(lead_cycles=200)
    await env.wait_radio(first + 300)
    now = await env.frame_now()
    want = 0 if load is None else load
    cocotb.log.info(f"{where}: FRAME_NOW {now:#x} on the first pulse, expected {want:#x}")
    if now != want:
        faults.append(f"{where}: FRAME_NOW {now:#x} on the first pulse, expected {want:#x}")
    before = [await env.read_counter(regs.stream_counter(STREAM, c)) for c in (LAST_GUARD, ALIGN_ERRORS)]
    # armed from the frame the pulse should have started, so a lost load leaves the stream silent
    cfg = StreamConfig(**{**PROBE.__dict__, "arm": (want + 2) & 0xFFFF})
    await env.set_coefficients(0, [1 << 16])
    await env.configure(STREAM, cfg)
    await env.write(regs.stream_reg(STREAM, regs.ENABLE), 1)
    enabled = env.radio_cycle()
    await env.wait_radio(first + 4 * period + TA + D_ALIGN + 200)

    spans = {STREAM: (cfg, enabled, None)}
    model = span_model(env, spans, {0: [1 << 16]}, [], env.radio_cycle(),
                       load=None if load is None else (load, first), since=first)
    faults += [f"{where}: {fault}" for fault in model.warnings + compare_outputs(env, model, STREAM, 2)]
    after = [await env.read_counter(regs.stream_counter(STREAM, c)) for c in (LAST_GUARD, ALIGN_ERRORS)]
    if after != before:
        faults.append(f"{where}: last-guard zeros and alignment errors went from {before} to {after}")
    await env.write(regs.stream_reg(STREAM, regs.ENABLE), 0)
    if not await wait_stopped(env, 1 << STREAM):
        faults.append(f"{where}: probe stream did not stop within 20 us")
    env.timing.stop()


async def sweep(dut, register, packet_too):
    """One write of `register` per target edge 0 to 20 after the reset release, each refused or applied."""
    env = BbyEnv(dut, PERIODS[0])
    await env.start()
    faults = []
    completions = {}
    if not packet_too:
        await env.set_period(PERIODS[0])
        if await status_clear(env):
            faults.append("STATUS.UPDATE still set 20 us after the first FRAME_PERIOD write")
    period = PERIODS[0] if not packet_too else regs.RESET_PERIOD
    waits = await write_waits(env)
    cocotb.log.info(f"a write takes {waits} wait cycles")

    for target, hold in [(n, h) for n in range(LAST_OFFSET + 1) for h in HOLDS]:
        where = f"{register} aimed at edge {target} after {hold} cycles in reset"
        if packet_too:
            period = regs.RESET_PERIOD
            dut.rst_pkt_ni.value = 0
            env.pending.clear()
        dut.rst_radio_ni.value = 0
        await env.clocks(hold, radio=True)
        if register == "FRAME_PERIOD":
            value = PERIODS[1] if period == PERIODS[0] else PERIODS[0]
            addr = regs.FRAME_PERIOD
        else:
            value = (0x4000 + 0x111 * (target + 1)) & 0xFFFF
            addr = regs.FRAME_LOAD
        done, refused = await write_across_release(env, addr, value, target - waits, packet_too)
        if refused is None:
            faults.append(f"{where}: no answer within {ANSWER_LIMIT} cycles")
            break
        completions.setdefault(done, []).append(refused)
        cocotb.log.info(f"{where}: completed on edge {done}, {'refused' if refused else 'accepted'}")

        status = await status_clear(env)
        if status:
            faults.append(f"{where}: STATUS {status:#x} 20 us after the write")
            break
        load = None
        if register == "FRAME_PERIOD" and not refused:
            period = value
        if register == "FRAME_LOAD" and not refused:
            load = value
            seen = await env.read(regs.FRAME_LOAD) & 0xFFFF
            if seen != value:
                faults.append(f"{where}: FRAME_LOAD reads {seen:#x}, expected {value:#x}")
        seen = await env.read(regs.FRAME_PERIOD)
        if seen != period:
            faults.append(f"{where}: FRAME_PERIOD reads {seen}, expected {period}")
        # the reset period is too long to play through, so a short one is written once the update is done
        if period == regs.RESET_PERIOD:
            period = PERIODS[0]
            await env.write(regs.FRAME_PERIOD, period)
            status = await status_clear(env)
            if status:
                faults.append(f"{where}: STATUS {status:#x} 20 us after a later FRAME_PERIOD write")
                break
        await probe_period(env, period, load, faults, where)
        # released together, the two resets may or may not report the radio reset
        irq = await env.read(regs.IRQ_STATUS)
        if irq & ~regs.IRQ_RADIO_RESET or not packet_too and irq != regs.IRQ_RADIO_RESET:
            faults.append(f"{where}: IRQ_STATUS {irq:#x}")
        await env.write(regs.IRQ_STATUS, irq)

    missing = [n for n in range(LAST_OFFSET + 1) if n not in completions]
    reached = [n for n in missing if n > min(completions, default=LAST_OFFSET)]
    cocotb.log.info(f"completion edges {sorted(completions)}; not reached {missing}")
    if reached:
        faults.append(f"no write completed on edges {reached}")
    report(env, faults)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_period_write_after_radio_reset(dut):
    """FRAME_PERIOD written on each packet cycle 0 to 20 after a radio reset ends is refused or applied."""
    await sweep(dut, "FRAME_PERIOD", packet_too=False)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_period_write_after_power_up(dut):
    """FRAME_PERIOD as the first access after both resets, on each packet cycle 0 to 20, refused or applied."""
    await sweep(dut, "FRAME_PERIOD", packet_too=True)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_load_write_after_radio_reset(dut):
    """FRAME_LOAD written on each packet cycle 0 to 20 after a radio reset ends is refused or applied, and the
    period sent again with the release still holds."""
    await sweep(dut, "FRAME_LOAD", packet_too=False)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_load_write_after_power_up(dut):
    """FRAME_LOAD as the first access after both resets, on each packet cycle 0 to 20, refused or applied."""
    await sweep(dut, "FRAME_LOAD", packet_too=True)
