"""Unit tests of bby_csr against the register model."""

import logging
import os
import random
import subprocess
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotbext.apb import Apb4Bus, ApbMaster

import csr_model as m
from csr_model import CsrModel, Environment, StreamConfig

CLOCK_PS = 1666
WATCHDOG_CYCLES = 400_000
STOP_SETTLE = 8
APB_SIGNALS = {"psel": "psel_i", "pwrite": "pwrite_i", "paddr": "paddr_i", "pwdata": "pwdata_i",
               "pready": "pready_o", "prdata": "prdata_o"}
APB_OPTIONAL = {"penable": "penable_i", "pstrb": "pstrb_i", "pprot": "pprot_i",
                "pslverr": "pslverr_o"}

# Addresses that no register holds
UNMAPPED = [0x0001, 0x0002, 0x0048, 0x00FC, 0x0180, 0x01FC, 0x0220, 0x03FC, 0x042C, 0x0430,
            0x043C, 0x05EC, 0x05F8, 0x0600, 0x0426, 0x0FFC, 0x10C0, 0x10FC, 0x17C0, 0x1800, 0x1FFC, 0x2780, 0x20F8,
            0x2080, 0x27FC, 0x2838, 0x283C, 0x2878, 0x2880, 0x28FC, 0x2910, 0x2914, 0x2A00,
            0x2B00, 0x3000, 0x8000, 0xFFFC, 0x0402, 0x3900, 0x2902]


# Radio event bits of one stream, and their width
RADIO_BIT = {"last_guard": 0, "saturated": 1, "align_error": 2, "arm_missed": 3, "switch_taken": 4}
RADIO_EVENTS = 5


def bits(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def radio_bits(stream, *kinds):
    return sum(1 << (RADIO_EVENTS * stream + RADIO_BIT[kind]) for kind in kinds)


class Bench:
    def __init__(self, dut, stop_delay=(10, 40), update_delay=(3, 12), resend=False):
        self.dut = dut
        self.resend = resend
        self.rng = random.Random(cocotb.RANDOM_SEED)
        self.env = Environment()
        self.model = CsrModel(self.env)
        self.cycle = 0
        self.stop_delay = stop_delay
        self.update_delay = update_delay
        self.updates = []
        self.high_water_pulses = 0
        self.stop_timer = [0] * m.NUM_STREAMS
        self.start_timer = [0] * m.NUM_STREAMS
        self.start_delay = 1
        self.history = {}
        self.events_on = False
        self.event_mix = {}
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_PS, unit="ps").start())
        self.idle_inputs()
        bus = Apb4Bus(dut, None, signals=APB_SIGNALS, optional_signals=APB_OPTIONAL)
        self.apb = ApbMaster(bus, dut.clk_i, timeout_max=64, seednum=cocotb.RANDOM_SEED)
        self.apb.return_int = True
        self.apb.log.setLevel(logging.INFO if os.environ.get("CSR_TRACE") else logging.WARNING)

    def idle_inputs(self):
        dut = self.dut
        dut.rst_ni.value = 0
        for name in ("psel_i", "penable_i", "pwrite_i", "paddr_i", "pwdata_i", "pstrb_i", "pprot_i",
                     "timebase_update_busy_i", "rx_outcome_valid_i", "rx_outcome_i",
                     "class_valid_i", "class_stream_i", "class_i", "zero_valid_i",
                     "zero_stream_i", "zero_count_i", "discard_valid_i", "discard_stream_i",
                     "radio_event_i", "radio_in_reset_i", "ecc_corrected_i",
                     "ecc_uncorrectable_i", "ecc_log_valid_i", "ecc_log_i", "ecc_zeroed_valid_i",
                     "ecc_zeroed_stream_i", "ecc_zeroed_count_i", "inject_taken_i",
                     "inject_done_i", "inject_missed_i", "reasm_event_valid_i",
                     "reasm_event_stream_i", "reasm_event_i"):
            getattr(dut, name).value = 0
        dut.stream_stopped_i.value = 0xFF
        self.drive_environment()

    def drive_environment(self):
        env = self.env
        time_mask = (1 << 40) - 1
        self.dut.epoch_i.value = (env.frame_now << 64 | (env.epoch & time_mask) << 24
                                  | env.epoch_period)
        self.dut.time_now_i.value = env.time_now & time_mask
        self.dut.tod_sec_i.value = env.tod_sec
        self.dut.tod_nsec_i.value = env.tod_nsec
        self.dut.free_count_i.value = env.free_cells
        self.dut.high_water_i.value = env.high_water

    def set_radio_reset(self, level):
        self.dut.radio_in_reset_i.value = level
        self.env.radio_in_reset = bool(level)

    async def start(self, radio_in_reset=0):
        self.set_radio_reset(radio_in_reset)
        await Timer(1, "ns")
        for _ in range(5):
            await RisingEdge(self.dut.clk_i)
            assert int(self.dut.pready_o.value) == 0, "pready high during reset"
        self.dut.rst_ni.value = 1
        cocotb.start_soon(self.watchdog())
        cocotb.start_soon(self.playout())
        cocotb.start_soon(self.timebase())
        cocotb.start_soon(self.events())
        await RisingEdge(self.dut.clk_i)

    async def watchdog(self):
        while self.cycle < WATCHDOG_CYCLES:
            await FallingEdge(self.dut.clk_i)
        assert False, f"watchdog: no end after {WATCHDOG_CYCLES} cycles"

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)

    # Datapath stand-ins

    async def playout(self):
        """Stream stop handshake: running a cycle after ENABLE, stopped a while after it clears."""
        while True:
            await FallingEdge(self.dut.clk_i)
            self.cycle += 1
            enable = int(self.dut.stream_enable_o.value)
            for s in range(m.NUM_STREAMS):
                running = bool(enable >> s & 1)
                if self.env.stopped[s] and (running or self.env.starting[s]):
                    self.env.starting[s] = True
                    self.start_timer[s] += 1
                    if self.start_timer[s] >= self.start_delay:
                        self.env.stopped[s] = False
                        self.env.starting[s] = False
                        self.start_timer[s] = 0
                elif running:
                    self.stop_timer[s] = 0
                elif not self.env.stopped[s]:
                    if self.stop_timer[s] == 0:
                        self.stop_timer[s] = self.rng.randint(*self.stop_delay)
                    self.stop_timer[s] -= 1
                    if self.stop_timer[s] == 0:
                        self.env.stopped[s] = True
            self.dut.stream_stopped_i.value = sum(int(v) << s for s, v in enumerate(self.env.stopped))
            if int(self.dut.high_water_clear_o.value):
                self.high_water_pulses += 1

    async def timebase(self):
        """Crossing stand-in: busy from the cycle after an update pulse for a few cycles.

        With resend on, updates offered while the radio side is in reset are dropped,
        and the current period is sent again in the first cycle after it.
        """
        dut = self.dut
        blocked = False
        while True:
            await FallingEdge(dut.clk_i)
            period = int(dut.period_update_o.value)
            load = int(dut.frame_load_update_o.value)
            sent = []
            if self.resend:
                if int(dut.radio_in_reset_i.value) or not int(dut.rst_ni.value):
                    blocked = True
                    continue
                if blocked:
                    blocked = False
                    sent.append(("resend", int(dut.period_value_o.value), self.cycle))
            if period or load:
                sent.append(("period" if period else "load",
                             int(dut.period_value_o.value) if period
                             else int(dut.frame_load_value_o.value), self.cycle))
            if not sent:
                continue
            self.updates += sent
            await RisingEdge(dut.clk_i)
            dut.timebase_update_busy_i.value = 1
            self.env.update_busy = True
            for _ in range(self.rng.randint(*self.update_delay)):
                await RisingEdge(dut.clk_i)
                assert int(dut.period_update_o.value) == 0
                assert int(dut.frame_load_update_o.value) == 0
            dut.timebase_update_busy_i.value = 0
            self.env.update_busy = False

    async def events(self):
        """Random counter events, counted in the model as they are driven."""
        dut = self.dut
        model = self.model
        while True:
            await FallingEdge(dut.clk_i)
            if not self.events_on:
                continue
            mix = self.event_mix
            rng = self.rng
            if rng.random() < mix.get("class", 0):
                stream, kind = rng.randrange(8), rng.randrange(7)
                dut.class_valid_i.value = 1
                dut.class_stream_i.value = stream
                dut.class_i.value = kind
                self.counted("scount", stream, kind, 1)
            else:
                dut.class_valid_i.value = 0
            if rng.random() < mix.get("zero", 0):
                stream = rng.choice(mix.get("zero_streams", range(8)))
                amount = mix.get("zero_amount") or rng.randint(0, 1024)
                dut.zero_valid_i.value = 1
                dut.zero_stream_i.value = stream
                dut.zero_count_i.value = amount
                self.counted("scount", stream, m.COUNT_ZERO, amount)
            else:
                dut.zero_valid_i.value = 0
            if rng.random() < mix.get("discard", 0):
                stream = rng.randrange(8)
                dut.discard_valid_i.value = 1
                dut.discard_stream_i.value = stream
                self.counted("scount", stream, m.COUNT_DISCARD, 1)
            else:
                dut.discard_valid_i.value = 0
            radio = 0
            for s in range(8):
                for bit, counter in ((0, m.COUNT_LAST_GUARD), (1, m.COUNT_SATURATED),
                                     (2, m.COUNT_ALIGN_ERROR)):
                    if rng.random() < mix.get("radio", 0):
                        radio |= 1 << (RADIO_EVENTS * s + bit)
                        self.counted("scount", s, counter, 1)
                        model.irq_status |= 1 << {0: m.IRQ_LAST_GUARD, 1: m.IRQ_SATURATION,
                                                  2: m.IRQ_ALIGN_ERROR}[bit]
                        if bit == 2:
                            model.align_error[s] = True
            dut.radio_event_i.value = radio
            valid = 0
            codes = 0
            for port in range(2):
                if rng.random() < mix.get("outcome", 0):
                    code = rng.randrange(7)
                    valid |= 1 << port
                    codes |= code << (3 * port)
                    self.counted("pcount", port, code, 1)
                    if code == m.OUTCOME_NO_CELL:
                        model.irq_status |= 1 << m.IRQ_NO_CELL
            dut.rx_outcome_valid_i.value = valid
            dut.rx_outcome_i.value = codes
            corrected = uncorrectable = 0
            if rng.random() < mix.get("ecc", 0):
                corrected = rng.randint(0, 4)
                uncorrectable = rng.randint(0, 4 - corrected)
                self.counted("gcount", 0, 0, corrected)
                self.counted("gcount", 0, 1, uncorrectable)
                if corrected:
                    model.irq_status |= 1 << m.IRQ_CORRECTED
                if uncorrectable:
                    model.irq_status |= 1 << m.IRQ_UNCORRECTABLE
            dut.ecc_corrected_i.value = corrected
            dut.ecc_uncorrectable_i.value = uncorrectable
            if rng.random() < mix.get("zeroed", 0):
                stream, amount = rng.randrange(8), rng.randint(1, 4)
                dut.ecc_zeroed_valid_i.value = 1
                dut.ecc_zeroed_stream_i.value = stream
                dut.ecc_zeroed_count_i.value = amount
                self.counted("scount", stream, m.COUNT_ECC_ZEROED, amount)
            else:
                dut.ecc_zeroed_valid_i.value = 0
            if rng.random() < mix.get("reasm", 0):
                stream = rng.randrange(8)
                kind = rng.choice(list(m.REASM_COUNTER))
                dut.reasm_event_valid_i.value = 1
                dut.reasm_event_stream_i.value = stream
                dut.reasm_event_i.value = kind
                self.counted("scount", stream, m.REASM_COUNTER[kind], 1)
                if kind == m.REASM_ENTRY_DROP:
                    model.irq_status |= 1 << m.IRQ_REASSEMBLY_DROP
            else:
                dut.reasm_event_valid_i.value = 0

    def counted(self, kind, group, index, amount):
        if kind == "scount":
            self.model.count(group, index, amount)
            value = self.model.stream_count[group][index]
        elif kind == "gcount":
            counts = self.model.global_count
            counts[index] = (counts[index] + amount) & m.COUNTER_MASK
            value = counts[index]
        else:
            self.model.port_count[group][index] = (self.model.port_count[group][index] + amount) & m.COUNTER_MASK
            value = self.model.port_count[group][index]
        self.history.setdefault((kind, group, index), [(0, 0)]).append((self.cycle, value))

    async def quiet_events(self):
        self.events_on = False
        await FallingEdge(self.dut.clk_i)
        for name in ("class_valid_i", "zero_valid_i", "discard_valid_i", "radio_event_i",
                     "rx_outcome_valid_i", "ecc_corrected_i", "ecc_uncorrectable_i",
                     "ecc_zeroed_valid_i", "reasm_event_valid_i"):
            getattr(self.dut, name).value = 0
        await self.cycles(6)

    def candidates(self, key, first, last):
        """Every model value of a counter between two cycles, the one in force at first included."""
        entries = self.history.get(key, [(0, 0)])
        values = []
        before = 0
        for cycle, value in entries:
            if cycle <= first:
                before = value
            elif cycle <= last:
                values.append(value)
        return [before] + values

    # Accesses

    async def write(self, addr, data, strb=0xF):
        error, effects = self.model.write(addr, data, strb)
        await self.apb.write(addr, data, strb=strb, error_expected=error)
        return error, effects

    async def read(self, addr, check=True):
        error, expected = self.model.read(addr)
        value = await self.apb.read(addr, error_expected=error)
        if check:
            assert value == expected, f"read 0x{addr:04x}: 0x{value:08x}, model 0x{expected:08x}"
        return value

    async def settle(self, cycles=None):
        """Wait until stops and time base updates are over, then let the model catch up."""
        await self.cycles(3)
        for _ in range(2000):
            if all(self.env.stopped[s] or self.model.enable[s] for s in range(m.NUM_STREAMS)) \
                    and not self.env.update_busy:
                break
            await RisingEdge(self.dut.clk_i)
        await self.cycles(cycles or STOP_SETTLE + 6)
        self.model.settle()

    async def raw_write(self, addr, data):
        """A write outside the model that returns PSLVERR."""
        dut = self.dut
        await RisingEdge(dut.clk_i)
        dut.psel_i.value = 1
        dut.pwrite_i.value = 1
        dut.paddr_i.value = addr
        dut.pwdata_i.value = data
        dut.pstrb_i.value = 0xF
        await RisingEdge(dut.clk_i)
        dut.penable_i.value = 1
        while True:
            await FallingEdge(dut.clk_i)
            if int(dut.pready_o.value):
                break
        error = int(dut.pslverr_o.value)
        await RisingEdge(dut.clk_i)
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        dut.pwrite_i.value = 0
        return error

    # Whole-state comparison

    def snapshot(self):
        dut = self.dut
        return {name: int(getattr(dut, name).value) for name in
                ("stream_cfg_o", "stream_enable_o", "eaxc_table_o", "coef_o", "tap_count_o",
                 "period_value_o", "frame_load_value_o", "switch_armed_o", "switch_cfg_o",
                 "switch_frame_o", "reassembly_o", "reassembly_timeout_o")}

    def check_outputs(self):
        model = self.model
        snap = self.snapshot()
        for s in range(m.NUM_STREAMS):
            got = bits(snap["stream_cfg_o"], m.STREAM_CFG_W * s, m.STREAM_CFG_W)
            assert got == model.cfg[s].packed(), f"stream_cfg_o[{s}] 0x{got:x}"
            assert bits(snap["stream_enable_o"], s, 1) == int(model.enable[s]), f"enable {s}"
            got = bits(snap["switch_cfg_o"], m.SWITCH_CFG_W * s, m.SWITCH_CFG_W)
            assert got == model.pending[s].packed(), f"switch_cfg_o[{s}] 0x{got:x}"
            assert bits(snap["switch_frame_o"], 16 * s, 16) == model.switch_frame[s], f"frame {s}"
            assert bits(snap["switch_armed_o"], s, 1) == int(model.switch_armed[s]), f"armed {s}"
        for port in range(m.NUM_PORTS):
            for entry in range(m.EAXC_ENTRIES):
                got = bits(snap["eaxc_table_o"], 20 * (16 * port + entry), 20)
                word = model.eaxc[port][entry]
                want = (word >> 31) << 19 | (word & 0xFFFF) << 3 | bits(word, 16, 3)
                assert got == want, f"eaxc_table_o[{port}][{entry}] 0x{got:x}"
        for coef_set in range(m.COEF_SETS):
            assert bits(snap["tap_count_o"], 7 * coef_set, 7) == model.taps[coef_set]
            for tap in range(m.TAPS_MAX):
                got = bits(snap["coef_o"], 18 * (48 * coef_set + tap), 18)
                assert got == model.coef[coef_set][tap], f"coef_o[{coef_set}][{tap}]"
        assert snap["period_value_o"] == model.period
        assert snap["frame_load_value_o"] == model.frame_load
        assert snap["reassembly_o"] == model.reassembly
        assert snap["reassembly_timeout_o"] == model.timeout

    async def read_all(self):
        for addr in range(0, m.REASSEMBLY_TIMEOUT + 4, 4):
            await self.read(addr)
        for port in range(m.NUM_PORTS):
            for entry in range(m.EAXC_ENTRIES):
                await self.read(m.eaxc_addr(port, entry))
        for coef_set in range(m.COEF_SETS):
            await self.read(m.taps_addr(coef_set))
        for s in range(m.NUM_STREAMS):
            for offset in m.STREAM_OFFSETS:
                await self.read(m.stream_addr(s, offset))

    async def read_coefs(self, sets=range(m.COEF_SETS)):
        for coef_set in sets:
            for tap in range(m.TAPS_MAX):
                await self.read(m.coef_addr(coef_set, tap))

    async def read_counters(self):
        for s in range(m.NUM_STREAMS):
            for c in range(m.STREAM_COUNTERS):
                await self.read(m.stream_counter_addr(s, c))
                await self.read(m.stream_counter_addr(s, c) + 4)
        for port in range(m.NUM_PORTS):
            for c in range(m.PORT_COUNTERS):
                await self.read(m.port_counter_addr(port, c))
                await self.read(m.port_counter_addr(port, c) + 4)
        for addr in (m.CORRECTED, m.UNCORRECTABLE):
            await self.read(addr)
            await self.read(addr + 4)

    # Stream set-up

    def valid_config(self, stream, rate=0, interp=1, decim=1, coef_set=0):
        cps = m.CYCLES_PER_SAMPLE[rate]
        period = self.model.period
        delay_drop = self.rng.randrange(64)
        room = -(-delay_drop * decim * cps // max(interp, 1))
        late = self.rng.randint(m.LATE_MIN + room, 100_000)
        return StreamConfig(rate=rate, packing=self.rng.randrange(3), interp=interp, decim=decim,
                            coef_set=coef_set, delay_drop=delay_drop,
                            early_limit=late + self.rng.randint(1, 100_000), late_limit=late,
                            timing_advance=self.rng.randrange(min(period - m.D_ALIGN, 1 << 24)),
                            arm_frame=(self.env.frame_now + self.rng.randint(2, 32767)) & 0xFFFF,
                            gain=self.rng.getrandbits(18)) if period % (cps * decim) == 0 else None

    async def configure(self, stream, cfg, taps=None):
        if taps is not None and not self.model.set_in_use(cfg.coef_set):
            await self.write(m.taps_addr(cfg.coef_set), taps)
        for offset, value in ((m.CFG, cfg.cfg_word()), (m.EARLY_LIMIT, cfg.early_limit),
                              (m.LATE_LIMIT, cfg.late_limit),
                              (m.TIMING_ADVANCE, cfg.timing_advance),
                              (m.ARM_FRAME, cfg.arm_frame), (m.GAIN, cfg.gain)):
            error, _ = await self.write(m.stream_addr(stream, offset), value)
            assert not error, "configuration refused in set-up"

    async def enable(self, stream, expect_ok=None):
        refusals = self.model.enable_refusals(stream)
        if expect_ok is not None:
            assert (not refusals) == expect_ok, f"set-up expected {expect_ok}, model {refusals}"
        error, _ = await self.write(m.stream_addr(stream, m.ENABLE), 1)
        await self.read(m.stream_addr(stream, m.ENABLE))
        return error


async def setup_cycle(dut):
    """Wait for the setup cycle of the access that a task has just started."""
    while True:
        await FallingEdge(dut.clk_i)
        if int(dut.psel_i.value) and not int(dut.penable_i.value):
            return


async def kept_over_clear(bench, bit, clear_mask, raise_event, lower_event):
    """Sweep a one-cycle event over a write that clears its IRQ_STATUS bit, and return whether each was kept."""
    dut = bench.dut
    kept = []
    for offset in range(12):
        task = cocotb.start_soon(bench.write(m.IRQ_STATUS, 1 << bit))
        await setup_cycle(dut)
        for _ in range(offset):
            await FallingEdge(dut.clk_i)
        raise_event()
        await FallingEdge(dut.clk_i)
        lower_event()
        await task
        await bench.cycles(4)
        status = await bench.read(m.IRQ_STATUS, check=False)
        kept.append(status >> bit & 1)
        await bench.write(m.IRQ_STATUS, clear_mask)
    return kept


async def new_bench(dut, **kwargs):
    bench = Bench(dut, **kwargs)
    await bench.start()
    return bench


@cocotb.test()
async def test_reset_and_first_read(dut):
    """pready stays low in reset, a read in the first cycle after reset, reset values."""
    bench = Bench(dut)
    dut.psel_i.value = 1
    dut.paddr_i.value = m.FRAME_PERIOD
    await Timer(1, "ns")
    for _ in range(8):
        await RisingEdge(dut.clk_i)
        dut.penable_i.value = bench.rng.randrange(2)
        assert int(dut.pready_o.value) == 0
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    await RisingEdge(dut.clk_i)

    # Release and set up in the same cycle, as the synchronized reset does
    dut.rst_ni.value = 1
    dut.psel_i.value = 1
    dut.pwrite_i.value = 0
    dut.paddr_i.value = m.ID
    await RisingEdge(dut.clk_i)
    dut.penable_i.value = 1
    waits = 0
    while True:
        await FallingEdge(dut.clk_i)
        if int(dut.pready_o.value):
            break
        waits += 1
        assert waits <= 8, "more than 8 wait states"
    assert int(dut.prdata_o.value) == m.BLOCK_ID
    assert int(dut.pslverr_o.value) == 0
    await RisingEdge(dut.clk_i)
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    await RisingEdge(dut.clk_i)

    cocotb.start_soon(bench.watchdog())
    cocotb.start_soon(bench.playout())
    cocotb.start_soon(bench.timebase())
    cocotb.start_soon(bench.events())
    await bench.read_all()
    await bench.read_coefs(sets=[0, 7])
    await bench.read_counters()
    bench.check_outputs()
    assert int(dut.irq_o.value) == 0
    assert bench.updates == [] and bench.high_water_pulses == 0


@cocotb.test()
async def test_register_readback(dut):
    """Accepted writes with random reserved bits read back and reach the outputs."""
    bench = await new_bench(dut)
    rng = bench.rng
    for _ in range(3):
        for port in range(m.NUM_PORTS):
            for entry in range(m.EAXC_ENTRIES):
                await bench.write(m.eaxc_addr(port, entry), rng.getrandbits(32))
        for coef_set in range(m.COEF_SETS):
            await bench.write(m.taps_addr(coef_set), rng.getrandbits(32))
        for _ in range(120):
            await bench.write(m.coef_addr(rng.randrange(8), rng.randrange(48)), rng.getrandbits(32))
        for s in range(m.NUM_STREAMS):
            for offset in list(range(0, m.GAIN + 4, 4)) + [m.PENDING_CFG, m.PENDING_GAIN]:
                await bench.write(m.stream_addr(s, offset), rng.getrandbits(32))
        await bench.write(m.IRQ_ENABLE, rng.getrandbits(32))
        await bench.write(m.FRAME_PERIOD, rng.randint(m.PERIOD_MIN, (1 << 24) - 1)
                          | rng.getrandbits(8) << 24)
        await bench.settle()
        await bench.write(m.FRAME_LOAD, rng.getrandbits(32))
        await bench.settle()
        await bench.read_all()
        bench.check_outputs()
    await bench.read_coefs()
    assert [u[0] for u in bench.updates] == ["period", "load"] * 3
    periods = [u[1] for u in bench.updates if u[0] == "period"]
    assert periods[-1] == bench.model.period
    assert [u[1] for u in bench.updates if u[0] == "load"][-1] == bench.model.frame_load


@cocotb.test()
async def test_refused_writes(dut):
    """Every refused write completes with PSLVERR and changes nothing."""
    bench = await new_bench(dut, stop_delay=(600, 700), update_delay=(60, 80))
    rng = bench.rng
    model = bench.model

    async def refused(addr, data, strb=0xF, moving=()):
        before = bench.snapshot()
        pulses = (len(bench.updates), bench.high_water_pulses)
        error, _ = await bench.write(addr, data, strb)
        assert error, f"model accepts 0x{addr:04x}"
        await bench.cycles(2)
        after = bench.snapshot()
        for name in moving:
            del before[name], after[name]
        assert after == before, f"refused write 0x{addr:04x} changed an output"
        assert (len(bench.updates), bench.high_water_pulses) == pulses, "refused write pulsed"
        if m.CsrModel.decode(addr) is not None:
            await bench.read(addr)

    # Partial strobes on writable registers
    for addr in (m.FRAME_PERIOD, m.FRAME_LOAD, m.HIGH_WATER, m.IRQ_ENABLE, m.eaxc_addr(1, 3),
                 m.taps_addr(2), m.coef_addr(5, 47), m.stream_addr(4, m.CFG),
                 m.stream_addr(4, m.GAIN), m.stream_addr(4, m.ENABLE)):
        for strb in (0x0, 0x1, 0x7, 0xE, 0x8):
            await refused(addr, rng.getrandbits(32) | 1, strb)

    # Read-only registers and counters
    for addr in m.GLOBAL_RO:
        await refused(addr, rng.getrandbits(32))
    for addr in (m.stream_counter_addr(0, 0), m.stream_counter_addr(3, 7) + 4,
                 m.stream_counter_addr(7, 11), m.port_counter_addr(0, 6),
                 m.port_counter_addr(1, 0) + 4):
        await refused(addr, rng.getrandbits(32))

    # Unmapped addresses, written and read
    for addr in UNMAPPED:
        await refused(addr, rng.getrandbits(32))
        await bench.read(addr)

    # Below the minimum period
    await refused(m.FRAME_PERIOD, m.PERIOD_MIN - 1)
    await refused(m.FRAME_PERIOD, 0)

    # Time base registers while an update is on its way
    await bench.write(m.FRAME_PERIOD, 61440 * 8)
    await refused(m.FRAME_LOAD, 7)
    await refused(m.FRAME_PERIOD, 61440 * 4)
    await bench.settle()
    dut.timebase_update_busy_i.value = 1
    bench.env.update_busy = True
    await bench.cycles(2)
    await refused(m.FRAME_PERIOD, 61440 * 4)
    await bench.read(m.STATUS)
    dut.timebase_update_busy_i.value = 0
    bench.env.update_busy = False
    await bench.settle()
    await bench.read(m.STATUS)

    # A running stream on set 3 and a stopping one on set 5
    await bench.configure(1, bench.valid_config(1, coef_set=3), taps=16)
    await bench.configure(2, bench.valid_config(2, coef_set=5), taps=48)
    assert not await bench.enable(1, expect_ok=True)
    assert not await bench.enable(2, expect_ok=True)
    await bench.cycles(4)
    await bench.write(m.stream_addr(2, m.ENABLE), 0)
    await bench.cycles(2)
    for stream in (1, 2):
        assert model.not_stopped(stream)
        for offset in range(0, m.GAIN + 4, 4):
            await refused(m.stream_addr(stream, offset), rng.getrandbits(32))
        await refused(m.stream_addr(stream, m.ENABLE), 1)
    for coef_set in (3, 5):
        await refused(m.taps_addr(coef_set), 8)
        await refused(m.coef_addr(coef_set, rng.randrange(48)), rng.getrandbits(18))
    await refused(m.FRAME_PERIOD, 61440 * 16)
    await refused(m.FRAME_LOAD, 1234)

    # Playout slow to leave stopped: an enable cleared at once still blocks writes
    bench.start_delay = 7
    await bench.configure(4, bench.valid_config(4, coef_set=6), taps=5)
    assert not model.enable_refusals(4)
    await bench.write(m.stream_addr(4, m.ENABLE), 1)
    await bench.write(m.stream_addr(4, m.ENABLE), 0)
    await refused(m.stream_addr(4, m.GAIN), 0x777)
    await refused(m.taps_addr(6), 7)
    await bench.settle()
    await bench.write(m.stream_addr(4, m.ENABLE), 1)
    await FallingEdge(dut.clk_i)
    dut.radio_event_i.value = radio_bits(4, "arm_missed")
    model.radio_event(4, arm_missed=True)
    await FallingEdge(dut.clk_i)
    dut.radio_event_i.value = 0
    await refused(m.stream_addr(4, m.ARM_FRAME), 0x777, moving=("stream_enable_o",))
    await bench.settle()
    bench.start_delay = 1

    # Other sets and stopped streams stay writable meanwhile
    await bench.write(m.coef_addr(4, 0), 0x2AAAA)
    await bench.write(m.stream_addr(6, m.GAIN), 0x1234)
    await bench.write(m.stream_addr(1, m.SSTATUS), 6)
    await bench.read_all()
    bench.check_outputs()

    # Stopped again, the same writes go through
    await bench.write(m.stream_addr(1, m.ENABLE), 0)
    await bench.settle()
    await bench.write(m.taps_addr(3), 9)
    await bench.write(m.coef_addr(5, 1), 0x3FFFF)
    await bench.write(m.stream_addr(2, m.GAIN), 0x10000)
    await bench.write(m.FRAME_LOAD, 99)
    await bench.settle()
    await bench.read_all()
    bench.check_outputs()


@cocotb.test()
async def test_enable_checks(dut):
    """Each enable rule on its own and at its edges, then random configurations."""
    bench = await new_bench(dut, stop_delay=(4, 12))
    rng = bench.rng
    model = bench.model
    stream = 5

    async def attempt(cfg, taps=24, period=None, frame_now=None):
        if period is not None and period != model.period:
            await bench.write(m.FRAME_PERIOD, period)
            await bench.settle()
        if frame_now is not None:
            bench.env.frame_now = frame_now
            bench.drive_environment()
            await bench.cycles(3)
        await bench.configure(stream, cfg, taps=taps)
        error = await bench.enable(stream)
        if not error:
            await bench.write(m.stream_addr(stream, m.ENABLE), 0)
            await bench.settle()
        return error

    base = bench.valid_config(stream, rate=1, interp=3, decim=4)
    base.timing_advance = 1000
    base.delay_drop = 0
    cases = []

    def case(expect_error, taps=24, period=None, frame_now=None, **changes):
        cfg = StreamConfig(**{**base.__dict__, **changes})
        cases.append((expect_error, cfg, taps, period, frame_now))

    case(False)
    for interp, decim, bad in ((0, 1, True), (1, 0, True), (9, 1, True), (1, 9, True),
                               (2, 4, True), (6, 3, True), (8, 8, True), (8, 7, False),
                               (7, 8, False), (1, 1, False), (5, 6, False)):
        case(bad, interp=interp, decim=decim, rate=0, period=4 * 840 * 1024)
    case(True, rate=3)
    case(True, packing=3)
    case(False, packing=2)
    case(True, taps=0)
    case(True, taps=49)
    case(True, taps=63)
    case(False, taps=48)
    case(False, taps=1)
    case(True, rate=0, interp=5, decim=1, period=4 * 840 * 1024)
    case(False, rate=0, interp=4, decim=1, period=4 * 840 * 1024)
    case(False, rate=2, interp=8, decim=1, period=4 * 840 * 1024)
    case(True, late_limit=m.LATE_MIN - 1, early_limit=5000)
    case(False, late_limit=m.LATE_MIN, early_limit=m.LATE_MIN + 1)
    case(True, late_limit=4000, early_limit=4000)
    case(True, late_limit=4000, early_limit=3999)
    # Room for the delay drop: L x (late - LATE_MIN) against K x M x cps
    for interp, decim, rate, drop in ((3, 4, 1, 9), (1, 8, 2, 63), (7, 2, 0, 21), (5, 8, 2, 40)):
        need = drop * decim * m.CYCLES_PER_SAMPLE[rate]
        assert need % interp == 0
        late = m.LATE_MIN + need // interp
        for offset, bad in ((0, False), (-1, True), (1, False)):
            case(bad, interp=interp, decim=decim, rate=rate, delay_drop=drop,
                 late_limit=late + offset, early_limit=late + 5000, period=128 * 8 * 105)
    case(True, interp=1, decim=1, rate=0, delay_drop=1, late_limit=m.LATE_MIN,
         early_limit=m.LATE_MIN + 1, period=128 * 8 * 105)
    case(False, interp=1, decim=1, rate=0, delay_drop=0, late_limit=m.LATE_MIN,
         early_limit=m.LATE_MIN + 1, period=128 * 8 * 105)
    case(False, timing_advance=61440 * 8 - m.D_ALIGN - 1, period=61440 * 8)
    case(True, timing_advance=61440 * 8 - m.D_ALIGN, period=61440 * 8)
    case(True, timing_advance=0xFFFFFF, period=61440 * 8)
    for decim, rate, period, bad in ((4, 1, 32 * 1000, False), (4, 1, 32 * 1000 + 8, True),
                                     (3, 1, 24 * 997, False), (3, 1, 24 * 997 + 8, True),
                                     (5, 2, 80 * 331, False), (5, 2, 80 * 331 + 16, True),
                                     (7, 0, 28 * 4099, False), (7, 0, 28 * 4099 + 4, True),
                                     (6, 1, 48 * 1111, False), (6, 1, 48 * 1111 + 16, True),
                                     (8, 2, 128 * 129, False), (8, 2, 128 * 129 + 64, True),
                                     (7, 2, 112 * 11 * 13, False), (7, 2, 112 * 143 + 16, True)):
        case(bad, rate=rate, interp=1, decim=decim, period=period, timing_advance=100)
    for ahead, bad in ((0, True), (1, True), (2, False), (32767, False), (32768, True),
                       (65535, True), (40000, True)):
        for now in (0x0000, 0xFFF0, 0x7FFF):
            case(bad, arm_frame=(now + ahead) & 0xFFFF, frame_now=now,
                 period=61440 * 8, timing_advance=1000)

    for expect_error, cfg, taps, period, frame_now in cases:
        error = await attempt(cfg, taps, period, frame_now)
        assert error == expect_error, f"enable {cfg} taps {taps}: error {error}"

    # Block-rate budget, with a stream that is stopping still counted
    await bench.write(m.FRAME_PERIOD, 4 * 840 * 64)
    await bench.settle()
    bench.env.frame_now = 100
    bench.drive_environment()

    async def reconfigure(s, rate, decim):
        await bench.configure(s, bench.valid_config(s, rate=rate, decim=decim), taps=8)

    for s in range(4):
        await reconfigure(s, 0, 1)
        assert not await bench.enable(s, expect_ok=True)
    await reconfigure(4, 2, 4)
    assert await bench.enable(4)
    await bench.write(m.stream_addr(0, m.ENABLE), 0)
    await bench.settle()
    assert not await bench.enable(4, expect_ok=True)
    assert await bench.enable(0)
    await reconfigure(0, 0, 2)
    assert not await bench.enable(0, expect_ok=True)
    bench.stop_delay = (300, 400)
    await bench.write(m.stream_addr(1, m.ENABLE), 0)
    await reconfigure(5, 0, 2)
    assert model.not_stopped(1)
    assert await bench.enable(5)
    bench.stop_delay = (4, 12)
    await bench.settle()
    assert not await bench.enable(5, expect_ok=True)
    for s in range(8):
        await bench.write(m.stream_addr(s, m.ENABLE), 0)
    await bench.settle()

    # Random configurations, some streams left running
    periods = [215040, 215040 + 4, 1024 * 105, 16384 * 7, 61440 * 8, 1024 * 63, 3 * 5 * 4096 + 32]
    for trial in range(150):
        if trial % 25 == 0:
            for s in range(8):
                await bench.write(m.stream_addr(s, m.ENABLE), 0)
            await bench.settle()
            await bench.write(m.FRAME_PERIOD, periods[trial // 25])
            await bench.settle()
        s = rng.randrange(8)
        if model.not_stopped(s):
            await bench.write(m.stream_addr(s, m.ENABLE), 0)
            await bench.settle()
        cfg = StreamConfig(rate=rng.choice([0, 1, 2, 2, 3]), packing=rng.choice([0, 1, 2, 3]),
                           interp=rng.randint(0, 9), decim=rng.randint(0, 9),
                           coef_set=rng.randrange(8), delay_drop=rng.randrange(64),
                           late_limit=rng.randint(1800, 3000), early_limit=rng.randint(1800, 4000),
                           timing_advance=rng.randint(model.period - 200, model.period),
                           arm_frame=(bench.env.frame_now + rng.choice([1, 2, 3, 32767, 32768]))
                           & 0xFFFF, gain=rng.getrandbits(18))
        if model.set_in_use(cfg.coef_set):
            cfg.coef_set = next((c for c in range(8) if not model.set_in_use(c)), cfg.coef_set)
        await bench.configure(s, cfg, taps=rng.choice([0, 1, 24, 48, 49]))
        error = await bench.enable(s)
        if not error and rng.random() < 0.5:
            await bench.write(m.stream_addr(s, m.ENABLE), 0)
        await bench.settle()
    await bench.read_all()
    bench.check_outputs()


@cocotb.test()
async def test_counters(dut):
    """Counts under events in every cycle, reads during events and the high-word latch."""
    bench = await new_bench(dut)
    rng = bench.rng
    bench.event_mix = {"class": 0.7, "zero": 0.5, "discard": 0.3, "radio": 0.15, "outcome": 0.6,
                       "ecc": 0.6, "zeroed": 0.5, "reasm": 0.6}
    bench.events_on = True

    async def read_counter(key):
        kind, group, index = key
        addr = {"scount": m.stream_counter_addr, "pcount": m.port_counter_addr,
                "gcount": lambda _, c: m.CORRECTED + 8 * c}[kind](group, index)
        first = bench.cycle
        low = await bench.read(addr, check=False)
        last = bench.cycle
        return addr, low, first, last

    # Reads and writes while events arrive in every cycle
    keys = [("scount", s, c) for s in range(8) for c in range(m.STREAM_COUNTERS)] + \
           [("pcount", p, c) for p in range(2) for c in range(7)] + \
           [("gcount", 0, c) for c in range(2)] * 8
    for _ in range(150):
        key = rng.choice(keys)
        addr, low, first, last = await read_counter(key)
        options = bench.candidates(key, first - 4, last)
        assert low in [v & 0xFFFFFFFF for v in options], f"{key} low 0x{low:x} not in {options}"
        high = await bench.read(addr + 4, check=False)
        assert any(v & 0xFFFFFFFF == low and v >> 32 == high for v in options), f"{key} high"
        if rng.random() < 0.3:
            await bench.write(m.IRQ_ENABLE, rng.getrandbits(6))
            await bench.write(m.eaxc_addr(rng.randrange(2), rng.randrange(16)), rng.getrandbits(32))

    # Latch across low-word wraps: sample counters of stream 3 grow by 2^24 - 1 per cycle
    bench.event_mix = {"zero": 1.0, "zero_streams": [3], "zero_amount": (1 << 24) - 1,
                       "class": 0.5, "outcome": 0.5}
    key = ("scount", 3, m.COUNT_ZERO)
    for _ in range(4):
        addr, low, first, last = await read_counter(key)
        options = [v for v in bench.candidates(key, first - 4, last) if v & 0xFFFFFFFF == low]
        assert options, "low word matches no model value"
        await bench.cycles(700)
        high = await bench.read(addr + 4, check=False)
        assert any(v >> 32 == high for v in options), f"latched high 0x{high:x}"
        assert bench.model.stream_count[3][m.COUNT_ZERO] >> 32 != high, "high word did not move"
        assert await bench.read(addr + 4, check=False) == high, "latch not held"

    # Another low read moves the latch, so the first counter's high word is live again
    addr, low, first, last = await read_counter(key)
    await bench.cycles(700)
    other = m.stream_counter_addr(0, 0)
    await bench.read(other, check=False)
    first = bench.cycle
    high = await bench.read(addr + 4, check=False)
    live = bench.candidates(key, first - 4, bench.cycle)
    assert any(v >> 32 == high for v in live), "high word not live after another low read"

    # Exact values once quiet
    await bench.quiet_events()
    await bench.read_counters()
    assert int(dut.irq_o.value) == int(bench.model.irq_line())


@cocotb.test()
async def test_interrupts(dut):
    """Status bits set by events, cleared by writing ones, masked onto irq_o."""
    bench = await new_bench(dut)
    rng = bench.rng
    model = bench.model
    dut_events = {
        m.IRQ_ALIGN_ERROR: ("radio_event_i", lambda s: radio_bits(s, "align_error")),
        m.IRQ_ARM_MISSED: ("radio_event_i", lambda s: radio_bits(s, "arm_missed")),
        m.IRQ_SATURATION: ("radio_event_i", lambda s: radio_bits(s, "saturated")),
        m.IRQ_LAST_GUARD: ("radio_event_i", lambda s: radio_bits(s, "last_guard")),
    }

    async def pulse(irq_bit, stream):
        await FallingEdge(dut.clk_i)
        if irq_bit == m.IRQ_NO_CELL:
            port = stream & 1
            dut.rx_outcome_valid_i.value = 1 << port
            dut.rx_outcome_i.value = m.OUTCOME_NO_CELL << (3 * port)
            model.outcome(port, m.OUTCOME_NO_CELL)
        elif irq_bit == m.IRQ_RADIO_RESET:
            bench.set_radio_reset(1)
            model.radio_reset()
        elif irq_bit in (m.IRQ_CORRECTED, m.IRQ_UNCORRECTABLE):
            words = stream % 4 + 1
            corrected = irq_bit == m.IRQ_CORRECTED
            dut.ecc_corrected_i.value = words if corrected else 0
            dut.ecc_uncorrectable_i.value = 0 if corrected else words
            model.word_counts(words if corrected else 0, 0 if corrected else words)
        else:
            name, value = dut_events[irq_bit]
            getattr(dut, name).value = value(stream)
            model.radio_event(stream, arm_missed=irq_bit == m.IRQ_ARM_MISSED,
                              align_error=irq_bit == m.IRQ_ALIGN_ERROR,
                              saturated=irq_bit == m.IRQ_SATURATION,
                              last_guard=irq_bit == m.IRQ_LAST_GUARD)
        await FallingEdge(dut.clk_i)
        dut.rx_outcome_valid_i.value = 0
        dut.radio_event_i.value = 0
        dut.ecc_corrected_i.value = 0
        dut.ecc_uncorrectable_i.value = 0
        if irq_bit == m.IRQ_RADIO_RESET:
            await bench.cycles(3)
            bench.set_radio_reset(0)
        await bench.cycles(4)

    async def check_line():
        await bench.cycles(3)
        assert int(dut.irq_o.value) == int(model.irq_line()), "irq_o"

    for _ in range(60):
        irq_bit = rng.randrange(8)
        await pulse(irq_bit, rng.randrange(8))
        await bench.settle()
        await bench.read(m.IRQ_STATUS)
        await bench.write(m.IRQ_ENABLE, rng.getrandbits(8))
        await check_line()
        await bench.read(m.stream_addr(rng.randrange(8), m.SSTATUS))
        if rng.random() < 0.5:
            await bench.write(m.IRQ_STATUS, rng.getrandbits(32))
            await check_line()
            await bench.read(m.IRQ_STATUS)
        if rng.random() < 0.3:
            s = rng.randrange(8)
            await bench.write(m.stream_addr(s, m.SSTATUS), rng.getrandbits(32))
            await bench.read(m.stream_addr(s, m.SSTATUS))

    # An event during the clearing write wins
    await bench.write(m.IRQ_ENABLE, 0xFF)
    bench.event_mix = {"radio": 1.0, "ecc": 1.0}
    bench.events_on = True
    await bench.cycles(4)
    await bench.write(m.IRQ_STATUS, 0xFF)
    await bench.write(m.stream_addr(6, m.SSTATUS), 0x6)
    await bench.read(m.IRQ_STATUS, check=False)
    status = await bench.read(m.IRQ_STATUS, check=False)
    expect = 1 << m.IRQ_SATURATION | 1 << m.IRQ_LAST_GUARD | 1 << m.IRQ_ALIGN_ERROR
    assert status & expect == expect, f"IRQ_STATUS 0x{status:x} lost an event"
    assert (await bench.read(m.stream_addr(6, m.SSTATUS), check=False)) & 2
    await bench.quiet_events()
    assert int(dut.irq_o.value) == 1
    await bench.write(m.IRQ_STATUS, 0xFF)
    await bench.read(m.IRQ_STATUS)
    await check_line()

    # One saturation pulse swept across a clearing write: once the pulse is
    # late enough to be kept it must stay kept
    def raise_saturation():
        dut.radio_event_i.value = radio_bits(2, "saturated")
        model.count(2, m.COUNT_SATURATED)

    def lower_saturation():
        dut.radio_event_i.value = 0

    kept = await kept_over_clear(bench, m.IRQ_SATURATION, 0xFF, raise_saturation, lower_saturation)
    assert kept[0] == 0 and kept[-1] == 1, kept
    assert kept == sorted(kept), f"an event was lost next to a clear: {kept}"
    await bench.read(m.IRQ_STATUS)
    await bench.read_counters()


@cocotb.test()
async def test_arm_missed(dut):
    """A missed arm frame sets status and interrupt and stops that stream only."""
    bench = await new_bench(dut, stop_delay=(60, 80))
    model = bench.model
    for s in (2, 4):
        await bench.configure(s, bench.valid_config(s, rate=2, interp=2, decim=1, coef_set=s),
                              taps=12)
        assert not await bench.enable(s, expect_ok=True)
    await bench.write(m.IRQ_ENABLE, 1 << m.IRQ_ARM_MISSED)
    await bench.cycles(4)
    assert int(dut.stream_enable_o.value) == 0x14

    await FallingEdge(dut.clk_i)
    dut.radio_event_i.value = radio_bits(4, "arm_missed")
    model.radio_event(4, arm_missed=True)
    await FallingEdge(dut.clk_i)
    dut.radio_event_i.value = 0
    await bench.cycles(4)
    assert int(dut.stream_enable_o.value) == 0x04
    assert int(dut.irq_o.value) == 1
    await bench.read(m.stream_addr(4, m.ENABLE))
    await bench.read(m.stream_addr(4, m.SSTATUS))
    await bench.read(m.STREAM_STOPPED)
    await bench.write(m.stream_addr(4, m.GAIN), 5)
    await bench.settle()
    await bench.read(m.stream_addr(4, m.SSTATUS))
    await bench.read(m.STREAM_STOPPED)
    await bench.read(m.IRQ_STATUS)
    await bench.write(m.stream_addr(4, m.GAIN), 5)
    await bench.write(m.stream_addr(4, m.SSTATUS), 4)
    await bench.read(m.stream_addr(4, m.SSTATUS))
    await bench.write(m.IRQ_STATUS, 1 << m.IRQ_ARM_MISSED)
    await bench.cycles(3)
    assert int(dut.irq_o.value) == 0
    await bench.read_all()
    bench.check_outputs()


@cocotb.test()
async def test_radio_reset(dut):
    """A radio reset stops every stream and holds BUSY, which refuses enables."""
    bench = Bench(dut, stop_delay=(60, 90))
    await bench.start(radio_in_reset=1)
    model = bench.model
    await bench.read(m.IRQ_STATUS)
    bench.set_radio_reset(0)
    await bench.cycles(3)
    await bench.read(m.IRQ_STATUS)

    for s in (0, 3, 7):
        await bench.configure(s, bench.valid_config(s, rate=1, decim=2, coef_set=1), taps=30)
        assert not await bench.enable(s, expect_ok=True)
    await bench.configure(5, bench.valid_config(5, rate=2, decim=1, coef_set=2), taps=30)
    await bench.write(m.IRQ_ENABLE, 1 << m.IRQ_RADIO_RESET)

    await FallingEdge(dut.clk_i)
    bench.set_radio_reset(1)
    model.radio_reset()
    await bench.cycles(3)
    assert int(dut.stream_enable_o.value) == 0
    assert int(dut.irq_o.value) == 1
    await bench.read(m.STATUS)
    assert model.busy
    assert await bench.enable(5)
    await bench.read(m.STREAM_STOPPED)
    bench.set_radio_reset(0)
    await bench.settle()
    await bench.read(m.STATUS)
    assert not model.busy
    assert not await bench.enable(5, expect_ok=True)

    # A radio reset swept across an enable while stream 0 runs, so BUSY holds:
    # whenever the write is answered, stream 5 ends up disabled
    await bench.write(m.stream_addr(5, m.ENABLE), 0)
    await bench.settle()
    answers = []
    for offset in range(10):
        assert not await bench.enable(0, expect_ok=True)
        await bench.configure(5, bench.valid_config(5, rate=2, decim=1, coef_set=2))
        assert not model.enable_refusals(5)
        task = cocotb.start_soon(bench.raw_write(m.stream_addr(5, m.ENABLE), 1))
        await setup_cycle(dut)
        for _ in range(offset):
            await FallingEdge(dut.clk_i)
        bench.set_radio_reset(1)
        model.radio_reset()
        answers.append(await task)
        await bench.cycles(3)
        assert int(dut.stream_enable_o.value) == 0, f"enabled through a radio reset at {offset}"
        bench.set_radio_reset(0)
        await bench.settle()
        await bench.read(m.STATUS)
        await bench.read(m.stream_addr(5, m.ENABLE))
    assert answers[0] == 1 and answers[-1] == 0, answers

    # Nothing running: BUSY clears once the radio side leaves reset
    await bench.write(m.stream_addr(5, m.ENABLE), 0)
    await bench.settle()
    await FallingEdge(dut.clk_i)
    bench.set_radio_reset(1)
    model.radio_reset()
    await bench.settle()
    await bench.read(m.STATUS)
    await bench.read(m.IRQ_STATUS)
    bench.set_radio_reset(0)
    await bench.settle()
    await bench.write(m.IRQ_STATUS, 1)
    await bench.read_all()
    bench.check_outputs()


async def write_across_release(bench, addr, data, start, release):
    """A raw write begun in cycle start of a radio reset that ends in cycle release.

    Returns PSLVERR, the cycle of pready counted from the first cycle out of reset,
    and whether the write is blocked in each cycle of the access: STATUS.UPDATE as
    the model has it, and for FRAME_LOAD also the radio reset or STATUS.BUSY,
    which clears two cycles after the reset ends because no stream runs.
    """
    dut = bench.dut
    task = None
    done = None
    update = []
    cycle = 0
    in_reset = [True, True]
    while cycle < release or task is None or not task.done():
        await RisingEdge(dut.clk_i)
        cycle += 1
        if cycle == release:
            bench.set_radio_reset(0)
        if cycle == start:
            task = cocotb.start_soon(bench.raw_write(addr, data))
        await FallingEdge(dut.clk_i)
        if task is not None and done is None and int(dut.psel_i.value):
            blocked = bench.model.update_active()
            if addr == m.FRAME_LOAD:
                blocked = blocked or any(in_reset) or bench.env.radio_in_reset
            update.append(blocked)
            if int(dut.pready_o.value):
                done = cycle
        in_reset = [in_reset[1], bench.env.radio_in_reset]
    return await task, done - release, update


async def sweep_over_release(bench, addr, power_up):
    """FRAME_PERIOD or FRAME_LOAD written at every cycle around the end of a radio reset."""
    dut = bench.dut
    model = bench.model
    hold = 12
    offsets = set()
    met = 0
    for lead in range(-10, 24):
        data = (m.PERIOD_MIN * 4 + 64 * (lead + 10) if addr == m.FRAME_PERIOD
                else bench.rng.getrandbits(16))
        await bench.settle()
        first = len(bench.updates)

        # Radio reset alone, or both resets with the radio side released later
        await RisingEdge(dut.clk_i)
        bench.set_radio_reset(1)
        if power_up:
            dut.rst_ni.value = 0
            model.reset()
            await bench.cycles(4)
            dut.rst_ni.value = 1
        else:
            model.radio_reset()
        error, offset, update = await write_across_release(bench, addr, data, hold + lead, hold)
        offsets.add(offset)

        # Refused while blocked, taken while clear, either when the two meet
        if all(update):
            assert error, f"write {offset} cycles after the reset taken while blocked"
        elif not any(update):
            assert not error, f"write {offset} cycles after the reset refused while clear"
        else:
            met += 1
        await bench.settle()
        if not error:
            assert model.write(addr, data) == (False, {"period" if addr == m.FRAME_PERIOD
                                                       else "load"})
            await bench.settle()

        # The radio side ends on the register value, taken after the write if it was accepted
        sent = bench.updates[first:]
        periods = [value for kind, value, _ in sent if kind != "load"]
        loads = [value for kind, value, _ in sent if kind == "load"]
        assert periods and periods[-1] == model.period, f"offset {offset}: {sent}"
        if addr == m.FRAME_PERIOD:
            assert not loads, f"offset {offset}: {sent}"
            if error:
                assert all(kind == "resend" for kind, _, _ in sent), f"offset {offset}: {sent}"
        elif error:
            assert not loads, f"offset {offset}: {sent}"
        elif offset >= 0:
            assert loads == [model.frame_load], f"offset {offset}: {sent}"
        else:
            # A load offered while the radio side is in reset is lost
            assert loads in ([], [model.frame_load]), f"offset {offset}: {sent}"
        await bench.read(addr)
        await bench.read(m.STATUS)
    assert set(range(21)) <= offsets, sorted(offsets)
    assert met, "no write met the resend"


@cocotb.test()
async def test_timebase_write_meets_resend(dut):
    """Time base writes completing 0 to 20 cycles after a radio reset or a power-up ends."""
    bench = Bench(dut, update_delay=(8, 12), resend=True)
    await bench.start(radio_in_reset=1)
    for power_up in (False, True):
        for addr in (m.FRAME_PERIOD, m.FRAME_LOAD):
            await sweep_over_release(bench, addr, power_up)
    await bench.settle()
    await bench.read_all()
    bench.check_outputs()


@cocotb.test()
async def test_timebase_and_cells(dut):
    """Period and frame load handover, live time and cell registers, the high-water restart."""
    bench = await new_bench(dut, update_delay=(20, 30))
    rng = bench.rng
    dut = bench.dut
    for _ in range(6):
        bench.env.frame_now = rng.getrandbits(16)
        bench.env.tod_sec = rng.getrandbits(48)
        bench.env.tod_nsec = rng.getrandbits(32)
        bench.env.free_cells = rng.randint(0, 8192)
        bench.env.high_water = rng.randint(0, 8192)
        bench.drive_environment()
        await bench.cycles(2)
        for addr in (m.FRAME_NOW, m.TOD_SEC_LO, m.TOD_SEC_HI, m.TOD_NSEC, m.FREE_CELLS,
                     m.HIGH_WATER):
            await bench.read(addr)

    expected = []
    for _ in range(4):
        period = rng.randint(m.PERIOD_MIN, (1 << 24) - 1)
        await bench.write(m.FRAME_PERIOD, period)
        await bench.read(m.STATUS)
        await bench.write(m.FRAME_LOAD, 5)
        await bench.write(m.FRAME_PERIOD, 2048)
        assert int(dut.period_value_o.value) == period
        await bench.settle()
        await bench.read(m.STATUS)
        load = rng.getrandbits(16)
        await bench.write(m.FRAME_LOAD, load)
        expected += [("period", period), ("load", load)]
        await bench.settle()
        await bench.read(m.FRAME_LOAD)
        await bench.read(m.FRAME_PERIOD)
    assert [u[:2] for u in bench.updates] == expected, bench.updates

    pulses = bench.high_water_pulses
    for data in (0, 0xFFFFFFFF, rng.getrandbits(32) & ~1, rng.getrandbits(32)):
        await bench.write(m.HIGH_WATER, data)
        await bench.cycles(3)
        pulses += 1
        assert bench.high_water_pulses == pulses, "one restart pulse per write"
    await bench.write(m.HIGH_WATER, 0, strb=0x3)
    await bench.cycles(3)
    assert bench.high_water_pulses == pulses


@cocotb.test()
async def test_tod_pair_across_pulse(dut):
    """A frame pulse between the two ToD seconds reads leaves the pair consistent."""
    bench = await new_bench(dut)
    rng = bench.rng
    env = bench.env

    async def pulse(seconds):
        env.tod_sec = seconds
        env.tod_nsec = rng.getrandbits(30)
        bench.drive_environment()
        await bench.cycles(2)

    # Before any low read the high word is live
    await pulse(0x0000_FFFF_FFFF)
    assert await bench.read(m.TOD_SEC_HI) == 0x0000

    # The pulse carries the seconds into the high word between the two reads
    before = 0x0000_FFFF_FFFF
    low = await bench.read(m.TOD_SEC_LO)
    await pulse(before + 1)
    high = await bench.read(m.TOD_SEC_HI)
    assert (high << 32 | low) == before, f"pair 0x{high:04x}_{low:08x} straddles the pulse"
    await bench.read(m.TOD_NSEC)
    assert await bench.read(m.TOD_SEC_HI) == 0x0000, "latch not held"
    low = await bench.read(m.TOD_SEC_LO)
    high = await bench.read(m.TOD_SEC_HI)
    assert (high << 32 | low) == before + 1

    # Random times, a pulse after every low read, counter reads in between
    for _ in range(12):
        seconds = rng.getrandbits(48)
        await pulse(seconds)
        nanoseconds = env.tod_nsec
        low = await bench.read(m.TOD_SEC_LO)
        await pulse(rng.getrandbits(48))
        if rng.random() < 0.5:
            await bench.read(m.stream_counter_addr(rng.randrange(8), rng.randrange(12)))
        high = await bench.read(m.TOD_SEC_HI)
        assert (high << 32 | low) == seconds, f"pair 0x{high:04x}_{low:08x}, time 0x{seconds:012x}"
        assert await bench.read(m.TOD_NSEC) == nanoseconds, "nanoseconds not from the latched capture"


@cocotb.test()
async def test_register_header(dut):
    """The C header gives the addresses, fields and reset values of the model."""
    header = Path(__file__).resolve().parents[3] / "sw" / "bby_regs.h"
    checks = {
        "BBY_ID_VALUE": m.BLOCK_ID, "BBY_FRAME_PERIOD_RESET": m.PERIOD_RESET,
        "BBY_FRAME_PERIOD_MIN": m.PERIOD_MIN, "BBY_LATE_MIN": m.LATE_MIN,
        "BBY_D_ALIGN": m.D_ALIGN, "BBY_CFG_RESET": StreamConfig().cfg_word(),
        "BBY_GAIN_UNITY": StreamConfig().gain, "BBY_IRQ_ALL": m.IRQ_MASK,
        "BBY_STATUS_BUSY": 1, "BBY_STATUS_UPDATE": 2,
        "BBY_EAXC_VALID": 1 << 31, "BBY_EAXC_STREAM_MASK": 7 << 16, "BBY_EAXC_ID_MASK": 0xFFFF,
        "BBY_COUNTER_HIGH": 4,
    }
    for name in ("ID", "FRAME_PERIOD", "FRAME_LOAD", "FRAME_NOW", "TOD_SEC_LO", "TOD_SEC_HI",
                 "TOD_NSEC", "STATUS", "FREE_CELLS", "HIGH_WATER", "IRQ_STATUS", "IRQ_ENABLE",
                 "STREAM_STOPPED", "CFG", "EARLY_LIMIT", "LATE_LIMIT", "TIMING_ADVANCE",
                 "ARM_FRAME", "GAIN", "ENABLE", "ECC_LOG", "ECC_INJECT", "ECC_STATUS",
                 "CORRECTED", "UNCORRECTABLE", "PENDING_CFG", "PENDING_GAIN", "SWITCH",
                 "REASSEMBLY", "REASSEMBLY_TIMEOUT"):
        checks[f"BBY_{name}"] = getattr(m, name)
    checks["BBY_SSTATUS"] = m.SSTATUS
    for name in ("RADIO_RESET", "ALIGN_ERROR", "ARM_MISSED", "NO_CELL", "SATURATION",
                 "LAST_GUARD", "UNCORRECTABLE", "CORRECTED", "SWITCH_DONE", "REASSEMBLY_DROP"):
        checks[f"BBY_IRQ_{name}"] = 1 << getattr(m, f"IRQ_{name}")
    cfg = StreamConfig(rate=3, packing=3, interp=15, decim=15, coef_set=7, phase=7,
                       delay_drop=63)
    full = cfg.cfg_word()
    for field, shift in (("RATE", 0), ("PACKING", 2), ("L", 4), ("M", 8), ("COEF_SET", 12),
                         ("K", 16), ("PHASE", 24)):
        checks[f"BBY_CFG_{field}_SHIFT"] = shift
    checks["BBY_CFG_RATE_MASK"] = full & 0x3
    checks["BBY_CFG_PACKING_MASK"] = full & 0xC
    checks["BBY_CFG_L_MASK"] = full & 0xF0
    checks["BBY_CFG_M_MASK"] = full & 0xF00
    checks["BBY_CFG_COEF_SET_MASK"] = full & 0x7000
    checks["BBY_CFG_K_MASK"] = full & 0x3F0000
    checks["BBY_CFG_PHASE_MASK"] = full & 0x7000000
    for port in range(m.NUM_PORTS):
        for entry in (0, 15):
            checks[f"BBY_EAXC({port}, {entry})"] = m.eaxc_addr(port, entry)
    for coef_set in (0, 7):
        checks[f"BBY_TAP_COUNT({coef_set})"] = m.taps_addr(coef_set)
        checks[f"BBY_COEF({coef_set}, 47)"] = m.coef_addr(coef_set, 47)
    checks["BBY_SSTATUS_SWITCH_DONE"] = m.STATUS_SWITCH_DONE
    checks["BBY_SSTATUS_SWITCH_CANCELLED"] = m.STATUS_SWITCH_CANCELLED
    checks["BBY_SWITCH_ARM"] = m.SWITCH_ARM
    checks["BBY_SWITCH_FRAME_MASK"] = 0xFFFF
    checks["BBY_PENDING_CFG_RESET"] = m.PendingConfig().word()
    checks["BBY_PENDING_CFG_MASK"] = m.PendingConfig(rate=3, interp=15, decim=15, coef_set=7,
                                                     phase=7).word()
    checks["BBY_PENDING_GAIN_RESET"] = m.PendingConfig().gain
    for s in (0, 7):
        checks[f"BBY_STREAM({s}, BBY_SSTATUS)"] = m.stream_addr(s, m.SSTATUS)
        checks[f"BBY_STREAM({s}, BBY_SWITCH)"] = m.stream_addr(s, m.SWITCH)
        checks[f"BBY_STREAM_COUNTER({s}, BBY_COUNT_ALIGN)"] = m.stream_counter_addr(s, 11)
        checks[f"BBY_STREAM_COUNTER({s}, BBY_COUNT_ZERO_FILL)"] = m.stream_counter_addr(s, 7)
    checks["BBY_STREAM_COUNTERS"] = m.STREAM_COUNTERS
    checks["BBY_ECC_LOG_VALID"] = m.LOG_VALID
    checks["BBY_ECC_LOG_SYNDROME_MASK"] = m.log_word(0x1FF, 0, 0, 0)
    checks["BBY_ECC_LOG_WORD_MASK"] = m.log_word(0, 3, 0, 0)
    checks["BBY_ECC_LOG_ROW_MASK"] = m.log_word(0, 0, 0xFFF, 0)
    checks["BBY_ECC_LOG_GROUP"] = m.log_word(0, 0, 0, 1)
    checks["BBY_ECC_LOG_WORD_SHIFT"] = 9
    checks["BBY_ECC_LOG_ROW_SHIFT"] = 11
    checks["BBY_ECC_INJECT_BIT_A_MASK"] = m.inject_word(bit_a=0xFF)
    checks["BBY_ECC_INJECT_BIT_B_MASK"] = m.inject_word(bit_b=0xFF)
    checks["BBY_ECC_INJECT_DOUBLE"] = m.inject_word(double=1)
    checks["BBY_ECC_INJECT_WORD_MASK"] = m.inject_word(word=3)
    checks["BBY_ECC_INJECT_CELL_MASK"] = m.inject_word(cell=31)
    checks["BBY_ECC_INJECT_PORT"] = m.inject_word(port=1)
    checks["BBY_ECC_INJECT_ARM"] = m.inject_word(arm=1)
    for field, shift in (("BIT_A", 0), ("BIT_B", 8), ("WORD", 17), ("CELL", 19)):
        checks[f"BBY_ECC_INJECT_{field}_SHIFT"] = shift
    checks["BBY_ECC_INJECT_BIT_MAX"] = m.CODE_BITS - 1
    checks["BBY_ECC_INJECT_CELL_MAX"] = m.MAX_FRAME_CELLS - 1
    checks["BBY_ECC_STATUS_INJECTED"] = m.STATUS_INJECTED
    checks["BBY_ECC_STATUS_MISSED"] = m.STATUS_MISSED
    checks["BBY_REASSEMBLY_ENABLE"] = 1
    checks["BBY_REASSEMBLY_TIMEOUT_RESET"] = m.TIMEOUT_RESET
    checks["BBY_REASSEMBLY_TIMEOUT_MIN"] = m.TIMEOUT_MIN
    checks["BBY_REASSEMBLY_TIMEOUT_MASK"] = 0xFFFFFF
    for s in (0, 7):
        checks[f"BBY_STREAM_COUNTER({s}, BBY_COUNT_ECC_ZEROED)"] = \
            m.stream_counter_addr(s, m.COUNT_ECC_ZEROED)
        checks[f"BBY_STREAM_COUNTER({s}, BBY_COUNT_REASSEMBLED)"] = \
            m.stream_counter_addr(s, m.COUNT_REASSEMBLED)
        checks[f"BBY_STREAM_COUNTER({s}, BBY_COUNT_FRAGMENTS_DROPPED)"] = \
            m.stream_counter_addr(s, m.COUNT_FRAGMENTS_DROPPED)
        checks[f"BBY_STREAM_COUNTER({s}, BBY_COUNT_ENTRIES_DROPPED)"] = \
            m.stream_counter_addr(s, m.COUNT_ENTRIES_DROPPED)
    for port in range(m.NUM_PORTS):
        checks[f"BBY_PORT_COUNTER({port}, BBY_OUTCOME_NO_CELL)"] = m.port_counter_addr(port, 5)
        checks[f"BBY_PORT_COUNTER({port}, BBY_OUTCOME_NOT_ECPRI)"] = m.port_counter_addr(port, 6)
    for addr_name, value in list(checks.items()):
        if addr_name.startswith(("BBY_EAXC(", "BBY_TAP_COUNT(", "BBY_COEF(", "BBY_STREAM(",
                                 "BBY_STREAM_COUNTER(", "BBY_PORT_COUNTER(")) \
                or addr_name in ("BBY_CORRECTED", "BBY_UNCORRECTABLE"):
            assert m.CsrModel.decode(value) is not None, f"{addr_name} is not mapped"
    lines = [f'    printf("%s %lu\\n", "{name}", (unsigned long)({name}));' for name in checks]
    lines.append('    printf("coef %ld %ld\\n", (long)bby_coef_value(0x20000u), '
                 '(long)bby_coef_value(0x1FFFFu));')
    source = Path("regs_header.c")
    source.write_text(f'#include <stdio.h>\n#include "{header}"\nint main(void)\n{{\n'
                      + "\n".join(lines) + "\n    return 0;\n}\n")
    subprocess.run(["gcc", "-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic", "-o",
                    "regs_header", str(source)], check=True)
    output = subprocess.run(["./regs_header"], check=True, capture_output=True, text=True).stdout
    got = {}
    for line in output.splitlines():
        name, _, value = line.rpartition(" ")
        got[name] = int(value)
    for name, want in checks.items():
        assert got[name] == want, f"{name} = 0x{got[name]:x}, model 0x{want:x}"
    assert output.splitlines()[-1] == "coef -131072 131071"


# Payload protection

def offered(dut):
    """ecc_inject_o as (arm, port, fields)."""
    value = int(dut.ecc_inject_o.value)
    return value >> 25 & 1, value >> 24 & 1, value & m.INJECT_FIELDS


def check_offer(bench):
    arm, port, fields = bench.model.offered()
    assert offered(bench.dut) == (int(arm), port, fields), \
        f"ecc_inject_o {offered(bench.dut)}, model {(int(arm), port, fields)}"


async def pulse(bench, name, value):
    await FallingEdge(bench.dut.clk_i)
    getattr(bench.dut, name).value = value
    await FallingEdge(bench.dut.clk_i)
    getattr(bench.dut, name).value = 0


async def swept_write(bench, addr, data, offset, name, value, lead=4):
    """A raw write with a one-cycle pulse on an input, offset cycles after its setup cycle."""
    dut = bench.dut
    await FallingEdge(dut.clk_i)

    async def delayed_write():
        await bench.cycles(lead)
        return await bench.raw_write(addr, data)

    task = cocotb.start_soon(delayed_write())
    for _ in range(lead + 1 + offset):
        await FallingEdge(dut.clk_i)
    pulsed = True
    if name == "inject_taken_i":
        # A parser binds on a cycle with the offer up and reports the take one cycle later
        pulsed = bool(offered(dut)[0])
        await FallingEdge(dut.clk_i)
        if pulsed:
            getattr(dut, name).value = value
    else:
        getattr(dut, name).value = value
    await FallingEdge(dut.clk_i)
    getattr(dut, name).value = 0
    error = await task
    await bench.cycles(2)
    return error, pulsed


def random_log(rng):
    return m.log_word(rng.getrandbits(9), rng.getrandbits(2), rng.getrandbits(12), rng.getrandbits(1))


async def log_event(bench, entry, words=1):
    dut = bench.dut
    await FallingEdge(dut.clk_i)
    dut.ecc_log_valid_i.value = 1
    dut.ecc_log_i.value = entry
    dut.ecc_uncorrectable_i.value = words
    bench.model.log_error(entry)
    bench.model.word_counts(0, words)
    await FallingEdge(dut.clk_i)
    dut.ecc_log_valid_i.value = 0
    dut.ecc_uncorrectable_i.value = 0


@cocotb.test()
async def test_ecc_reset_values(dut):
    """The release number and the reset values of the protection registers and counters."""
    bench = await new_bench(dut)
    assert await bench.read(m.ID) == 0x42424A14
    for addr in (m.ECC_LOG, m.ECC_INJECT, m.ECC_STATUS, m.CORRECTED, m.CORRECTED + 4,
                 m.UNCORRECTABLE, m.UNCORRECTABLE + 4):
        assert await bench.read(addr) == 0, f"0x{addr:04x} after reset"
    for s in range(m.NUM_STREAMS):
        assert await bench.read(m.stream_counter_addr(s, m.COUNT_ECC_ZEROED)) == 0
    assert int(dut.ecc_inject_o.value) == 0
    for addr in (m.CORRECTED, m.UNCORRECTABLE + 4, m.stream_counter_addr(3, m.COUNT_ECC_ZEROED)):
        error, _ = await bench.write(addr, 1)
        assert error, "counter write accepted"


@cocotb.test()
async def test_ecc_inject_refusals(dut):
    """Every refusal of ECC_INJECT, its edges, and random words against the model."""
    bench = await new_bench(dut)
    rng = bench.rng
    model = bench.model
    word = m.inject_word

    async def attempt(data, strb=0xF, expect=None):
        before = int(dut.ecc_inject_o.value)
        error, _ = await bench.write(m.ECC_INJECT, data, strb)
        if expect is not None:
            assert error == expect, f"ECC_INJECT 0x{data:08x}: error {error}"
        await bench.cycles(2)
        if error:
            assert int(dut.ecc_inject_o.value) == before, "refused write moved the injection"
        check_offer(bench)
        await bench.read(m.ECC_INJECT)
        return error

    async def withdraw():
        assert not await attempt(rng.getrandbits(31), expect=False)
        assert not model.armed()

    for data in (word(bit_a=137, arm=1), word(bit_a=255, arm=1), word(cell=24, arm=1),
                 word(cell=31, bit_a=3, arm=1), word(double=1, bit_a=4, bit_b=137, arm=1),
                 word(double=1, bit_a=9, bit_b=9, arm=1), word(double=1, bit_a=136, bit_b=136, arm=1),
                 word(double=1, bit_a=0, bit_b=255, arm=1), word(double=1, bit_a=200, bit_b=3, arm=1)):
        await attempt(data | rng.getrandbits(6) << 25, expect=True)

    for data in (word(bit_a=136, cell=23, word=3, port=1, arm=1), word(arm=1),
                 word(double=1, bit_a=0, bit_b=136, arm=1), word(double=1, bit_a=136, bit_b=0, arm=1),
                 word(double=0, bit_a=5, bit_b=5, cell=1, arm=1),
                 word(double=0, bit_a=5, bit_b=250, cell=7, arm=1)):
        assert not await attempt(data | rng.getrandbits(6) << 25, expect=False)
        assert model.armed()

        # Armed, so a second arming is refused whatever it holds
        await attempt(word(bit_a=1, arm=1), expect=True)
        await attempt(data, expect=True)
        await withdraw()

    # Partial strobes
    for strb in (0x0, 0x7, 0x8, 0xE):
        await attempt(word(bit_a=2, arm=1), strb=strb, expect=True)
    assert not model.armed()

    # Random words, armed or not
    for _ in range(150):
        data = rng.getrandbits(32)
        if rng.random() < 0.5:
            data = data & ~(0x1F << 19) | rng.randrange(26) << 19
            data = data & ~0xFF | rng.randrange(130, 140)
        await attempt(data)
    if model.armed():
        await withdraw()
    assert model.ecc_status == 0
    await bench.read(m.ECC_STATUS)


@cocotb.test()
async def test_ecc_inject_sequences(dut):
    """Arm, take, done, missed and withdraw through the parser pulses, and their races with writes."""
    bench = await new_bench(dut)
    rng = bench.rng
    model = bench.model
    word = m.inject_word

    async def arm(data):
        error, _ = await bench.write(m.ECC_INJECT, data)
        assert not error
        await bench.cycles(2)
        check_offer(bench)

    async def take(port):
        assert offered(dut)[0] == 1 and offered(dut)[1] == port
        model.inject_taken()
        await pulse(bench, "inject_taken_i", 1 << port)
        check_offer(bench)
        assert offered(dut)[0] == 0, "still offered after the take"

    async def finish(port, done):
        model.inject_finished(done)
        await pulse(bench, "inject_done_i" if done else "inject_missed_i", 1 << port)
        await bench.cycles(2)
        check_offer(bench)
        await bench.read(m.ECC_INJECT)
        await bench.read(m.ECC_STATUS)

    # Offered from the cycle after the arming write completes
    data = word(bit_a=17, bit_b=99, double=1, word=2, cell=5, port=1, arm=1)
    model.write(m.ECC_INJECT, data)
    task = cocotb.start_soon(bench.apb.write(m.ECC_INJECT, data))
    while True:
        await FallingEdge(dut.clk_i)
        if int(dut.pready_o.value):
            break
        assert offered(dut)[0] == 0
    assert offered(dut)[0] == 0, "offered in the cycle the arming write completes"
    for _ in range(3):
        await FallingEdge(dut.clk_i)
        if offered(dut)[0]:
            break
    check_offer(bench)
    assert offered(dut) == (1, 1, data & m.INJECT_FIELDS)
    await task
    await bench.read(m.ECC_INJECT)

    # Taken, a withdrawal only stores the fields, then done
    await bench.cycles(rng.randint(0, 20))
    await take(1)
    await bench.read(m.ECC_INJECT)
    error, _ = await bench.write(m.ECC_INJECT, word(bit_a=3, cell=2))
    assert not error and model.armed()
    await bench.read(m.ECC_INJECT)
    check_offer(bench)
    assert (await bench.write(m.ECC_INJECT, word(bit_a=3, arm=1)))[0], "armed twice"
    await finish(1, done=True)
    assert model.ecc_status == m.STATUS_INJECTED

    # Missed on port 0, then both status bits cleared one at a time
    await arm(word(bit_a=136, cell=23, port=0, arm=1))
    await take(0)
    await bench.cycles(rng.randint(0, 30))
    await finish(0, done=False)
    assert model.ecc_status == m.STATUS_INJECTED | m.STATUS_MISSED
    for clear in (0, m.STATUS_MISSED, 0xFFFFFFFC, m.STATUS_INJECTED):
        await bench.write(m.ECC_STATUS, clear)
        await bench.read(m.ECC_STATUS)

    # Withdrawn before any take, so no outcome
    for port in (0, 1):
        await arm(word(bit_a=port, port=port, arm=1))
        await bench.cycles(rng.randint(0, 10))
        await bench.write(m.ECC_INJECT, word(bit_a=7, port=port))
        check_offer(bench)
        await bench.read(m.ECC_INJECT)
    assert model.ecc_status == 0

    # A take swept across a withdrawal: taken in or before the commit cycle, it stays armed
    withdrawn = []
    for offset in range(-2, 8):
        await arm(word(bit_a=offset + 2, port=1, arm=1))
        fields = word(bit_a=50 + offset, cell=offset + 2)
        error, took = await swept_write(bench, m.ECC_INJECT, fields, offset, "inject_taken_i", 2)
        assert not error
        if took:
            model.inject_taken()
        model.inject_write(fields)
        withdrawn.append(int(not took))
        check_offer(bench)
        await bench.read(m.ECC_INJECT)
        if took:
            await finish(1, done=True)
            await bench.write(m.ECC_STATUS, 3)
    assert withdrawn[0] == 0 and withdrawn[-1] == 1, f"withdrawn by offset {withdrawn}"
    assert withdrawn == sorted(withdrawn), f"withdrawn by offset {withdrawn}"

    # Done swept across a write of ARM = 0: fields stored, ARM clear, outcome kept
    for offset in range(-2, 8):
        await arm(word(bit_a=1, port=0, arm=1))
        await take(0)
        fields = word(bit_a=60 + offset, word=offset & 3)
        error, _ = await swept_write(bench, m.ECC_INJECT, fields, offset, "inject_done_i", 1)
        assert not error
        model.inject_finished(True)
        model.inject_write(fields)
        check_offer(bench)
        await bench.read(m.ECC_INJECT)
        await bench.read(m.ECC_STATUS)
        await bench.write(m.ECC_STATUS, 3)

    # Missed swept across a write of ARM = 1: refused when ARM was 1 in its setup cycle
    for offset in range(-3, 6):
        await arm(word(bit_a=2, port=1, arm=1))
        await take(1)
        data = word(bit_a=70 + offset, cell=3, port=offset & 1, arm=1)
        error, _ = await swept_write(bench, m.ECC_INJECT, data, offset, "inject_missed_i", 2)
        model.inject_finished(False)
        assert error == (offset >= 0), f"missed at {offset}: error {error}"
        if not error:
            model.inject_write(data)
        check_offer(bench)
        await bench.read(m.ECC_INJECT)
        await bench.read(m.ECC_STATUS)
        if model.armed():
            await bench.write(m.ECC_INJECT, 0)
        await bench.write(m.ECC_STATUS, 3)
    await bench.read_all()


@cocotb.test()
async def test_ecc_log(dut):
    """First uncorrectable word held, later ones counted only, clear, and a word at the clear."""
    bench = await new_bench(dut)
    rng = bench.rng
    model = bench.model

    first = random_log(rng)
    await log_event(bench, first, 2)
    await bench.cycles(3)
    assert await bench.read(m.ECC_LOG) == m.LOG_VALID | first
    for _ in range(6):
        await log_event(bench, random_log(rng), rng.randint(1, 4))
        await bench.cycles(rng.randint(0, 3))
    await bench.cycles(3)
    await bench.read(m.ECC_LOG)
    await bench.read(m.UNCORRECTABLE)

    # Writes without bit 31 change nothing
    for data in (0, 0x7FFFFFFF, rng.getrandbits(31)):
        assert not (await bench.write(m.ECC_LOG, data))[0]
        await bench.read(m.ECC_LOG)
    assert (await bench.write(m.ECC_LOG, m.LOG_VALID, strb=0x7))[0]
    await bench.read(m.ECC_LOG)

    # Clear, then words on consecutive cycles: the first one stays
    await bench.write(m.ECC_LOG, m.LOG_VALID | rng.getrandbits(31))
    assert await bench.read(m.ECC_LOG) == 0
    await FallingEdge(dut.clk_i)
    entries = [random_log(rng) for _ in range(3)]
    for entry in entries:
        dut.ecc_log_valid_i.value = 1
        dut.ecc_log_i.value = entry
        model.log_error(entry)
        await FallingEdge(dut.clk_i)
    dut.ecc_log_valid_i.value = 0
    await bench.cycles(3)
    assert await bench.read(m.ECC_LOG) == m.LOG_VALID | entries[0]

    # A word swept across the clearing write, the log full before it
    logged = []
    for offset in range(-3, 9):
        entry = random_log(rng)
        await bench.cycles(2)
        assert model.log & m.LOG_VALID
        dut.ecc_log_i.value = entry
        error, _ = await swept_write(bench, m.ECC_LOG, m.LOG_VALID, offset, "ecc_log_valid_i", 1)
        assert not error
        value = await bench.read(m.ECC_LOG, check=False)
        assert value in (0, m.LOG_VALID | entry), f"ECC_LOG 0x{value:08x} at {offset}"
        logged.append(int(value != 0))
        model.log = value
        if not value:
            await log_event(bench, random_log(rng))
        await bench.cycles(3)
        await bench.read(m.ECC_LOG)
    assert logged[0] == 0, f"a word before the clearing write survived it: {logged}"
    assert all(logged[3 + 4:]), f"a word decoded as the clearing write completed was lost: {logged}"
    assert logged == sorted(logged), f"logged by offset {logged}"


@cocotb.test()
async def test_ecc_counters(dut):
    """Word counts of 0 to 4 a cycle, ECC_ZEROED per stream, and the low-word latch."""
    bench = await new_bench(dut)
    rng = bench.rng
    model = bench.model

    # Random amounts in every cycle, exact once quiet
    bench.event_mix = {"ecc": 1.0, "zeroed": 0.7}
    bench.events_on = True
    await bench.cycles(300)
    await bench.quiet_events()
    await bench.read_counters()
    await bench.read(m.IRQ_STATUS)

    # Each stream on its own, the others must not move
    for s in range(m.NUM_STREAMS):
        await FallingEdge(dut.clk_i)
        for amount in [rng.randint(1, 4) for _ in range(rng.randint(1, 6))]:
            dut.ecc_zeroed_valid_i.value = 1
            dut.ecc_zeroed_stream_i.value = s
            dut.ecc_zeroed_count_i.value = amount
            model.count(s, m.COUNT_ECC_ZEROED, amount)
            await FallingEdge(dut.clk_i)
        dut.ecc_zeroed_valid_i.value = 0
        await bench.cycles(4)
        for other in range(m.NUM_STREAMS):
            await bench.read(m.stream_counter_addr(other, m.COUNT_ECC_ZEROED))

    # Word counters preloaded just below a low-word wrap, read across it under events
    for index in (0, 1, 0, 1):
        key = ("gcount", 0, index)
        addr = m.CORRECTED + 8 * index
        value = (1 << 32) - rng.randint(50, 60) + (rng.getrandbits(16) << 32)
        counter = dut.u_counters.g_global[index].u_counter
        counter.low_q.value = value & 0xFFFFFF
        counter.high_q.value = value >> 24
        model.global_count[index] = value
        bench.history[key] = [(bench.cycle, value)]
        await bench.cycles(2)
        bench.event_mix = {"ecc": 1.0}
        bench.events_on = True
        first = bench.cycle
        low = await bench.read(addr, check=False)
        options = [v for v in bench.candidates(key, first - 4, bench.cycle) if v & 0xFFFFFFFF == low]
        assert options, f"{key} low 0x{low:x} matches no model value"
        await bench.cycles(200)
        assert model.global_count[index] >> 32 == (value >> 32) + 1, "the low word did not wrap"
        high = await bench.read(addr + 4, check=False)
        assert any(v >> 32 == high for v in options), f"{key} latched high 0x{high:x}"
        assert high == value >> 32, "high word read live, not latched"
        await bench.quiet_events()
        await bench.read(addr)
        await bench.read(addr + 4)
    await bench.read_counters()


# Fragment reassembly

async def reasm_pulse(bench, stream, kind):
    """One reassembly event, driven for one cycle and counted in the model."""
    dut = bench.dut
    await FallingEdge(dut.clk_i)
    dut.reasm_event_valid_i.value = 1
    dut.reasm_event_stream_i.value = stream
    dut.reasm_event_i.value = kind
    bench.counted("scount", stream, m.REASM_COUNTER[kind], 1)
    if kind == m.REASM_ENTRY_DROP:
        bench.model.irq_status |= 1 << m.IRQ_REASSEMBLY_DROP
    await FallingEdge(dut.clk_i)
    dut.reasm_event_valid_i.value = 0


@cocotb.test()
async def test_reassembly_registers(dut):
    """REASSEMBLY and REASSEMBLY_TIMEOUT reset values, writes, refusals and outputs."""
    bench = await new_bench(dut, stop_delay=(300, 400))
    rng = bench.rng
    model = bench.model
    assert await bench.read(m.REASSEMBLY) == 0
    assert await bench.read(m.REASSEMBLY_TIMEOUT) == m.TIMEOUT_RESET
    bench.check_outputs()

    # Accepted with every stream stopped, reserved bits dropped
    for value in (1, 0xFFFFFFFF, 0xFFFFFFFE, 0x80000001):
        error, _ = await bench.write(m.REASSEMBLY, value)
        assert not error
        assert await bench.read(m.REASSEMBLY) == value & 1
        bench.check_outputs()
    for value in (m.TIMEOUT_MIN, 0xFFFFFF, 0xFF000400, 49_152, rng.randint(1024, 1 << 24)):
        error, _ = await bench.write(m.REASSEMBLY_TIMEOUT, value)
        assert not error
        assert await bench.read(m.REASSEMBLY_TIMEOUT) == value & 0xFFFFFF
        bench.check_outputs()

    # Timeout below the minimum, and partial strobes
    kept = model.timeout
    for value in (0, 1, m.TIMEOUT_MIN - 1, 0xFF0003FF):
        error, _ = await bench.write(m.REASSEMBLY_TIMEOUT, value)
        assert error, f"timeout 0x{value:x} taken"
    for strb in (0x1, 0x7, 0xE):
        error, _ = await bench.write(m.REASSEMBLY_TIMEOUT, 0x2000, strb)
        assert error
        error, _ = await bench.write(m.REASSEMBLY, 0, strb)
        assert error
    assert await bench.read(m.REASSEMBLY_TIMEOUT) == kept
    bench.check_outputs()

    # REASSEMBLY refused while one stream runs and while it stops
    enabled = model.reassembly
    await bench.configure(5, bench.valid_config(5), taps=12)
    assert not await bench.enable(5, expect_ok=True)
    await bench.cycles(4)
    error, _ = await bench.write(m.REASSEMBLY, enabled ^ 1)
    assert error, "REASSEMBLY written with a stream running"
    error, _ = await bench.write(m.REASSEMBLY_TIMEOUT, 5000)
    assert not error, "the timeout is writable at any time"
    await bench.write(m.stream_addr(5, m.ENABLE), 0)
    await bench.cycles(2)
    assert model.not_stopped(5)
    error, _ = await bench.write(m.REASSEMBLY, enabled ^ 1)
    assert error, "REASSEMBLY written with a stream stopping"
    assert int(dut.reassembly_o.value) == enabled
    await bench.settle()
    error, _ = await bench.write(m.REASSEMBLY, enabled ^ 1)
    assert not error
    await bench.read_all()
    bench.check_outputs()


@cocotb.test()
async def test_reassembly_counters(dut):
    """Reassembly events on every stream, one in each cycle of a read, and IRQ bit 9."""
    bench = await new_bench(dut)
    rng = bench.rng
    model = bench.model

    # Every stream and every kind, with only entry drops setting the interrupt
    await bench.write(m.IRQ_ENABLE, 1 << m.IRQ_REASSEMBLY_DROP)
    for stream in range(m.NUM_STREAMS):
        for kind in (m.REASM_DONE, m.REASM_FRAGMENT_DROP):
            for _ in range(stream + 1):
                await reasm_pulse(bench, stream, kind)
    await bench.cycles(4)
    assert await bench.read(m.IRQ_STATUS) == 0
    assert int(dut.irq_o.value) == 0
    await reasm_pulse(bench, 6, m.REASM_ENTRY_DROP)
    await bench.cycles(4)
    assert await bench.read(m.IRQ_STATUS) == 1 << m.IRQ_REASSEMBLY_DROP
    assert int(dut.irq_o.value) == 1
    await bench.write(m.IRQ_STATUS, 1 << m.IRQ_REASSEMBLY_DROP)
    await bench.cycles(3)
    assert int(dut.irq_o.value) == 0
    for stream in range(m.NUM_STREAMS):
        await reasm_pulse(bench, stream, m.REASM_ENTRY_DROP)
    await bench.cycles(4)
    await bench.read(m.IRQ_STATUS)
    await bench.read_counters()
    for stream in range(m.NUM_STREAMS):
        assert model.stream_count[stream][m.COUNT_REASSEMBLED] == stream + 1
        assert model.stream_count[stream][m.COUNT_ENTRIES_DROPPED] == 1 + (stream == 6)

    # One event swept over the cycles of a read of its own counter. The read
    # returns the count before or after the event, and the event is never lost.
    for offset in range(10):
        stream, kind = rng.randrange(m.NUM_STREAMS), rng.choice(list(m.REASM_COUNTER))
        counter = m.REASM_COUNTER[kind]
        before = model.stream_count[stream][counter]
        task = cocotb.start_soon(bench.read(m.stream_counter_addr(stream, counter), check=False))
        await setup_cycle(dut)
        for _ in range(offset):
            await FallingEdge(dut.clk_i)
        dut.reasm_event_valid_i.value = 1
        dut.reasm_event_stream_i.value = stream
        dut.reasm_event_i.value = kind
        model.reasm_event(stream, kind)
        await FallingEdge(dut.clk_i)
        dut.reasm_event_valid_i.value = 0
        low = await task
        assert low in (before, before + 1), f"read {low} around an event on {before}"
        await bench.cycles(4)
        await bench.read(m.stream_counter_addr(stream, counter))

    # An entry drop swept over a write that clears IRQ_STATUS is kept once it
    # comes late enough
    def raise_entry_drop():
        dut.reasm_event_valid_i.value = 1
        dut.reasm_event_stream_i.value = 2
        dut.reasm_event_i.value = m.REASM_ENTRY_DROP
        model.count(2, m.COUNT_ENTRIES_DROPPED)

    def lower_entry_drop():
        dut.reasm_event_valid_i.value = 0

    kept = await kept_over_clear(bench, m.IRQ_REASSEMBLY_DROP, 0x3FF, raise_entry_drop, lower_entry_drop)
    assert kept[0] == 0 and kept[-1] == 1, kept
    assert kept == sorted(kept), f"an entry drop was lost next to a clear: {kept}"

    # Random events on every stream in every cycle, then exact totals
    bench.event_mix = {"reasm": 1.0, "class": 0.5}
    bench.events_on = True
    await bench.cycles(500)
    await bench.quiet_events()
    await bench.read_counters()
    await bench.read(m.IRQ_STATUS)
    for stream in range(m.NUM_STREAMS):
        assert all(model.stream_count[stream][c] > 0 for c in m.REASM_COUNTER.values())
