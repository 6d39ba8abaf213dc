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

import regs  # noqa: E402
from ecpri import PACK_16, RX_ACCEPTED, RX_NO_CELL, IqMessage, sample_bytes  # noqa: E402
from mac import BeatDriver  # noqa: E402
from playout import GATE_GUARD, StreamConfig  # noqa: E402
from stimulus import LATE, StreamPlan, build_messages, packet_of, program_stream  # noqa: E402
from test_exhaustion import ANCHOR, MESSAGE_SAMPLES  # noqa: E402
from test_scenarios import span_model, wait_stopped  # noqa: E402
from test_top import bring_up, log_model, report  # noqa: E402

CELL_BYTES = 64
MESSAGES_PER_FRAME = 8
P = 4 * MESSAGE_SAMPLES * MESSAGES_PER_FRAME
EARLY_WIDE = 180_000
ARM_AHEAD = 12
TA = 200
BURST_LEAD = 110_000
SHORT_SAMPLES = 16
SHORT_PER_STREAM = 3
SHORT_SPACING = 20


def cells_of(message):
    return -(-sample_bytes(message.packing, message.count) // CELL_BYTES)


def cell_outcomes(messages):
    """Which messages of one port find their cells, taken in order from a buffer with nothing else in use.

    A message that runs out part way gives its cells back before the next one is stored, so it only
    ever sees what the messages before it left. Returns the verdicts, the cells still free and the most
    cells that were in use at once."""
    free = regs.NUM_CELLS
    peak = 0
    stored = []
    for message in messages:
        need = cells_of(message)
        if need <= free:
            free -= need
            peak = max(peak, regs.NUM_CELLS - free)
            stored.append(True)
        else:
            peak = regs.NUM_CELLS
            stored.append(False)
    return stored, free, peak


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_one_port_uses_every_cell(dut):
    """Port 0 alone fills the buffer: every cell is used before the first frame goes without, and once the
    buffer is full every later frame is counted as no cell."""
    env, first, faults = await bring_up(dut, P)
    rng = random.Random(41)
    arm = await env.frame_now() + ARM_AHEAD

    # Eight streams at 1/2 fill the engine exactly, all on port 0. The arm frame is far enough out that
    # no position is decided before the streams stop.
    await env.set_coefficients(0, [1 << 16])
    plans = []
    for stream in range(8):
        cfg = StreamConfig(rate=0, packing=PACK_16, L=1, M=2, coef_set=0, early=EARLY_WIDE, late=LATE, ta=TA,
                           arm=arm)
        plans.append(StreamPlan(stream, cfg, 0, 0x0E00 + stream, stream, MESSAGE_SAMPLES))
    for plan in plans:
        await program_stream(env, plan)
    await env.write(regs.IRQ_ENABLE, regs.IRQ_NO_CELL)
    await env.write(regs.HIGH_WATER, 0)

    # Seq 0, the head of every window, is never sent, so every message stays stored. The anchor goes
    # first, then the higher numbers and last the lower ones, stream by stream in turn.
    frames = list(range(arm, arm + 64 // MESSAGES_PER_FRAME))
    messages = {plan.stream: build_messages(plan, frames, rng, P)[:64] for plan in plans}
    order = [ANCHOR] + list(range(ANCHOR + 1, 64)) + list(range(1, ANCHOR))
    burst = [messages[plan.stream][seq] for seq in order for plan in plans]
    stored, free, _ = cell_outcomes(burst)
    cocotb.log.info(f"{len(burst)} messages of {cells_of(burst[0])} cells: {sum(stored)} find cells, "
                    f"{free} cells left")

    epoch = first + arm * P
    await env.wait_radio(epoch - BURST_LEAD)
    driver = BeatDriver(dut, 0, dut.clk_pkt_i)
    for message in burst:
        driver.send(bytes(packet_of(plans[0], message)))
    while driver.busy:
        await env.clocks(64)
    await env.clocks(2000)

    # one-cell messages for slots whose long message found no cell, taken lowest first
    free_slots = {plan.stream: sorted(m.seq for m, ok in zip(burst, stored) if not ok and m.pc_id == plan.eaxc_id)
                  for plan in plans}
    short = []
    for k in range(SHORT_PER_STREAM):
        for plan in plans:
            long_message = messages[plan.stream][free_slots[plan.stream][k]]
            samples = [(rng.randint(-9000, 9000), rng.randint(-9000, 9000)) for _ in range(SHORT_SAMPLES)]
            short.append(IqMessage(plan.eaxc_id, long_message.seq, long_message.frame, long_message.index,
                                   SHORT_SAMPLES, PACK_16, samples))
    short_stored, free, peak = cell_outcomes(burst + short)
    short_stored = short_stored[len(burst):]
    for message in short:
        driver.send(bytes(packet_of(plans[0], message)))
        await env.clocks(SHORT_SPACING)
    while driver.busy:
        await env.clocks(16)
    await env.clocks(500)
    if free != 0 or peak != regs.NUM_CELLS:
        faults.append(f"stimulus leaves {free} cells free and a peak of {peak}, expected a full buffer")

    # buffer state before any gate can free a cell
    gate = epoch + TA - LATE + GATE_GUARD
    cells_free = await env.read(regs.FREE_CELLS)
    mark = await env.read(regs.HIGH_WATER)
    if cells_free != free:
        faults.append(f"FREE_CELLS {cells_free} with port 1 idle, expected {free}")
    if mark != peak:
        faults.append(f"HIGH_WATER {mark}, expected {peak}")

    # outcomes per port, counted from the cell rule
    sent = burst + short
    verdicts = stored + short_stored
    want = [[0] * 7, [0] * 7]
    want[0][RX_ACCEPTED] = sum(verdicts)
    want[0][RX_NO_CELL] = len(sent) - sum(verdicts)
    for port in range(2):
        values = await env.port_counters(port)
        cocotb.log.info(f"port {port}: outcomes {values}")
        if values != want[port]:
            faults.append(f"port {port}: outcomes {values}, expected {want[port]}")
    irq = await env.read(regs.IRQ_STATUS)
    if irq != regs.IRQ_NO_CELL:
        faults.append(f"IRQ_STATUS {irq:#x}, expected NO_CELL alone")
    if str(dut.irq_o.value) != "1":
        faults.append("irq_o low with NO_CELL set and enabled")

    # the model classes what found cells, which must all be on time
    arrivals = env.mac_monitor.arrivals
    if len(arrivals) != len(sent) or any(a.port != 0 for a in arrivals):
        faults.append(f"{len(arrivals)} frames seen at the ports, {len(sent)} sent on port 0")
    kept = [a for a, ok in zip(arrivals, verdicts) if ok]
    spans = {s: (cfg, enable, None) for s, (cfg, enable) in env.streams.items()}
    model = span_model(env, spans, env.coefs, kept, env.radio_cycle())
    faults += model.warnings
    log_model(model)
    for plan in plans:
        expected = model.stream_counters(plan.stream)[:7]
        values = (await env.stream_counters(plan.stream))[:7]
        on_time = sum(1 for m, ok in zip(sent, verdicts) if ok and m.pc_id == plan.eaxc_id)
        if expected != [on_time] + [0] * 6:
            faults.append(f"stream {plan.stream}: model classes {expected}, expected {on_time} on time")
        if values != expected:
            faults.append(f"stream {plan.stream}: class counters {values}, expected {expected}")
    if env.radio_cycle() >= gate:
        faults.append(f"buffer read at cycle {env.radio_cycle()}, after the first gate at {gate}")

    # a stop gives every cell back
    for plan in plans:
        await env.stop(plan.stream)
    if not await wait_stopped(env, 0xFF):
        faults.append("streams did not stop within 20 us")
    cells_free = await env.read(regs.FREE_CELLS)
    if cells_free != regs.NUM_CELLS:
        faults.append(f"FREE_CELLS {cells_free} after the streams stopped")
    for port in range(2):
        values = await env.port_counters(port)
        if values != want[port]:
            faults.append(f"port {port}: outcomes {values} after the stops, expected {want[port]}")
    report(env, faults)
