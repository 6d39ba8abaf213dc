# Top-level testbench environment for bby_top

import logging
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.apb import ApbBus, ApbMaster

import regs
from bby_model import BbyModel
from duc import DucMonitor
from frames import write_pcap
from mac import MacFrame, MacMonitor, MacSource
from playout import PendingConfig, StreamConfig
from timing import TimingUnit

PKT_PERIOD_PS = 1667
RADIO_PERIOD_PS = 2035


class Watchdog:
    """Fails the test when neither a strobe, an accepted beat nor a register access is seen for too long."""

    def __init__(self, env, limit_cycles):
        self.env = env
        self.limit = limit_cycles
        self.task = cocotb.start_soon(self._run())

    def progress(self):
        mon = self.env.mac_monitor
        return (self.env.duc.strobes, mon.beats[0], mon.beats[1], self.env.apb_count)

    async def _run(self):
        seen = self.progress()
        while True:
            await Timer(self.limit * RADIO_PERIOD_PS, "ps")
            now = self.progress()
            if now == seen:
                raise AssertionError(f"watchdog: no progress in {self.limit} radio cycles")
            seen = now


class BbyEnv:
    def __init__(self, dut, period=26880, watchdog_cycles=200_000):
        self.dut = dut
        self.period = period
        self.apb_count = 0
        self.sent = []
        self.eaxc = {}
        self.coefs = {}
        self.streams = {}
        self.stops = {}
        self.pending = {}
        self.switches = {}
        self.radio_resets = []
        self.reassembly = []
        self.reassembly_timeouts = []
        self.watchdog_cycles = watchdog_cycles

    # Bring-up
    async def start(self):
        dut = self.dut
        # give the asynchronous resets a falling edge, so a random start state is cleared before any clock
        dut.rst_pkt_ni.value = 1
        dut.rst_radio_ni.value = 1
        await Timer(1, "ns")
        dut.rst_pkt_ni.value = 0
        dut.rst_radio_ni.value = 0
        for port in range(2):
            getattr(dut, f"mac{port}_tvalid_i").value = 0
            getattr(dut, f"mac{port}_tlast_i").value = 0
            getattr(dut, f"mac{port}_tuser_i").value = 0
            getattr(dut, f"mac{port}_tkeep_i").value = 0
            getattr(dut, f"mac{port}_tdata_i").value = 0
        for name in ("psel_i", "penable_i", "pwrite_i", "paddr_i", "pwdata_i", "pstrb_i", "pprot_i", "frame_pulse_i",
                     "tod_sec_i", "tod_nsec_i"):
            getattr(dut, name).value = 0
        await Timer(1, "ns")
        self.origin = int(get_sim_time("ps"))
        self.pkt_clock = Clock(dut.clk_pkt_i, PKT_PERIOD_PS, unit="ps", period_high=PKT_PERIOD_PS // 2, impl="gpi")
        self.pkt_clock.start()
        Clock(dut.clk_radio_i, RADIO_PERIOD_PS, unit="ps", period_high=RADIO_PERIOD_PS // 2, impl="gpi").start()

        self.timing = TimingUnit(dut, RADIO_PERIOD_PS, self.origin)
        bus = ApbBus(dut, None,
                     signals={"psel": "psel_i", "penable": "penable_i", "pwrite": "pwrite_i", "paddr": "paddr_i",
                              "pwdata": "pwdata_i", "pready": "pready_o", "prdata": "prdata_o"},
                     optional_signals={"pstrb": "pstrb_i", "pprot": "pprot_i", "pslverr": "pslverr_o"})
        self.apb = ApbMaster(bus, dut.clk_pkt_i, timeout_max=64)
        self.apb.log.setLevel(logging.WARNING)
        # PSLVERR is judged here, because the master raises it inside its own task where no test can catch it
        self.apb.pslverr_present = False
        self.apb_errors = []
        self._apb_done = Event()
        self.apb._run_coroutine_obj.cancel()
        self.apb._run_coroutine_obj = None
        self.macs = [MacSource(dut, port, dut.clk_pkt_i) for port in range(2)]
        for mac in self.macs:
            mac.log.setLevel(logging.WARNING)
            mac.stream.log.setLevel(logging.WARNING)
        self.mac_monitor = MacMonitor(dut, dut.clk_pkt_i, dut.rst_pkt_ni, self.radio_cycle)
        self.duc = DucMonitor(dut, RADIO_PERIOD_PS, self.origin, dut.rst_radio_ni, dut.rst_pkt_ni)
        await self.clocks(20)
        dut.rst_pkt_ni.value = 1
        dut.rst_radio_ni.value = 1
        await self.clocks(20)
        self.watchdog = Watchdog(self, self.watchdog_cycles)

    async def clocks(self, count, radio=False):
        clock = self.dut.clk_radio_i if radio else self.dut.clk_pkt_i
        for _ in range(count):
            await RisingEdge(clock)

    def radio_cycle(self):
        """Number of the latest radio clock edge."""
        return (int(get_sim_time("ps")) - self.origin) // RADIO_PERIOD_PS

    async def wait_radio(self, cycle):
        """Return a quarter cycle after radio edge `cycle`."""
        target = self.origin + cycle * RADIO_PERIOD_PS + RADIO_PERIOD_PS // 4
        now = int(get_sim_time("ps"))
        if target > now:
            await Timer(target - now, "ps")

    # Resets
    async def reset_pkt(self, cycles=16):
        self.dut.rst_pkt_ni.value = 0
        self.pending.clear()
        await self.clocks(cycles)
        await Timer(PKT_PERIOD_PS // 4, "ps")
        self.dut.rst_pkt_ni.value = 1

    async def reset_radio(self, cycles=16):
        """Returns the radio cycles of the first edge inside the reset and of the last one."""
        self.dut.rst_radio_ni.value = 0
        start = self.radio_cycle() + 1
        self.radio_resets.append(start)
        await self.clocks(cycles, radio=True)
        await Timer(RADIO_PERIOD_PS // 4, "ps")
        self.dut.rst_radio_ni.value = 1
        return start, self.radio_cycle()

    # Packet clock pause
    async def stop_pkt_clock(self):
        """Stops the packet clock just after a falling edge, so it rests low. Returns the radio cycle."""
        await FallingEdge(self.dut.clk_pkt_i)
        self.pkt_clock.stop()
        self.dut.clk_pkt_i.value = 0
        return self.radio_cycle()

    def restart_pkt_clock(self):
        """Starts the packet clock again with a rising edge now."""
        self.pkt_clock.start(start_high=True)
        return self.radio_cycle()

    # Registers
    async def _observe_apb(self):
        dut = self.dut
        waits = 0
        while True:
            await RisingEdge(dut.clk_pkt_i)
            if dut.psel_i.value != 1 or dut.penable_i.value != 1:
                continue
            if dut.pready_o.value == 1:
                self._apb_slverr = int(dut.pslverr_o.value)
                self._apb_done.set()
                if waits > 8:
                    self.apb_errors.append(f"pready held low for {waits} cycles at {get_sim_time('ns'):.0f} ns")
                return
            waits += 1

    def _check_slverr(self, what, refused):
        seen = bool(self._apb_slverr)
        if seen != refused:
            self.apb_errors.append(f"{what}: PSLVERR {'missing' if refused else 'seen'}")

    async def _park_apb(self):
        # The master polls the clock on every cycle while idle, which costs more than the rest of the
        # testbench, so it is stopped after each access and started again for the next one.
        await self._apb_done.wait()
        self.apb._run_coroutine_obj.cancel()
        self.apb._run_coroutine_obj = None
        self.dut.psel_i.value = 0
        self.dut.penable_i.value = 0

    async def write(self, addr, value, refused=False, strobe=-1):
        self.apb_count += 1
        self._apb_slverr = None
        self._apb_done.clear()
        cocotb.start_soon(self._observe_apb())
        self.apb._restart()
        await self.apb.write(addr, value & 0xFFFFFFFF, strb=strobe)
        await self._park_apb()
        self._check_slverr(f"write {addr:#06x} <- {value:#x}", refused)

    async def try_write(self, addr, value):
        """Write that the test expects may be refused. Returns True when PSLVERR was seen."""
        errors = len(self.apb_errors)
        await self.write(addr, value)
        refused = bool(self._apb_slverr)
        self.apb_errors[errors:] = [e for e in self.apb_errors[errors:] if "PSLVERR" not in e]
        return refused

    async def read(self, addr, refused=False):
        self.apb_count += 1
        self._apb_slverr = None
        self._apb_done.clear()
        cocotb.start_soon(self._observe_apb())
        self.apb._restart()
        data = await self.apb.read(addr)
        await self._park_apb()
        self._check_slverr(f"read {addr:#06x}", refused)
        return int.from_bytes(data, "little")

    async def read_counter(self, addr):
        low = await self.read(addr)
        high = await self.read(addr + 4)
        return (high & 0xFFFF) << 32 | low

    async def stream_counters(self, stream):
        return [await self.read_counter(regs.stream_counter(stream, c)) for c in range(12)]

    async def reassembly_counters(self, stream):
        """REASSEMBLED, FRAGMENTS_DROPPED and ENTRIES_DROPPED of a stream."""
        return [await self.read_counter(regs.stream_counter(stream, c))
                for c in (regs.REASSEMBLED, regs.FRAGMENTS_DROPPED, regs.ENTRIES_DROPPED)]

    async def port_counters(self, port):
        return [await self.read_counter(regs.port_counter(port, c)) for c in range(7)]

    # Configuration
    async def set_period(self, period):
        self.period = period
        await self.write(regs.FRAME_PERIOD, period)

    async def set_eaxc(self, port, entry, eaxc_id, stream, valid=True):
        await self.write(regs.eaxc_entry(port, entry), regs.eaxc_word(eaxc_id, stream, valid))
        self.eaxc[(port, entry)] = (eaxc_id, stream, valid)

    async def set_coefficients(self, coef_set, taps):
        for index, value in enumerate(taps):
            await self.write(regs.tap(coef_set, index), value & 0x3FFFF)
        await self.write(regs.tap_count(coef_set), len(taps))
        self.coefs[coef_set] = list(taps)

    async def configure(self, stream, cfg: StreamConfig):
        await self.write(regs.stream_reg(stream, regs.CFG), cfg.cfg_word())
        await self.write(regs.stream_reg(stream, regs.EARLY_LIMIT), cfg.early)
        await self.write(regs.stream_reg(stream, regs.LATE_LIMIT), cfg.late)
        await self.write(regs.stream_reg(stream, regs.TIMING_ADVANCE), cfg.ta)
        await self.write(regs.stream_reg(stream, regs.ARM_FRAME), cfg.arm)
        await self.write(regs.stream_reg(stream, regs.GAIN), cfg.gain)

    async def enable(self, stream, cfg: StreamConfig, refused=False):
        await self.write(regs.stream_reg(stream, regs.ENABLE), 1, refused=refused)
        if not refused:
            self.streams[stream] = (cfg, self.radio_cycle())

    async def stop(self, stream):
        await self.write(regs.stream_reg(stream, regs.ENABLE), 0)
        self.stops[stream] = self.radio_cycle()

    async def set_reassembly(self, enabled, refused=False):
        await self.write(regs.REASSEMBLY, int(enabled), refused=refused)
        if not refused:
            self.reassembly.append((self.radio_cycle(), bool(enabled)))

    async def set_reassembly_timeout(self, cycles, refused=False):
        await self.write(regs.REASSEMBLY_TIMEOUT, cycles, refused=refused)
        if not refused:
            self.reassembly_timeouts.append((self.radio_cycle(), cycles & 0xFFFFFF))

    async def stream_status(self, stream):
        return await self.read(regs.stream_reg(stream, regs.STREAM_STATUS))

    # Hitless switching
    async def set_pending(self, stream, pending: PendingConfig, refused=False):
        await self.write(regs.stream_reg(stream, regs.PENDING_CFG), regs.pending_word(pending), refused=refused)
        await self.write(regs.stream_reg(stream, regs.PENDING_GAIN), pending.gain, refused=refused)
        if not refused:
            self.pending[stream] = pending

    async def arm_switch(self, stream, frame, refused=False):
        """Writes SWITCH with ARM set. An accepted arm is kept as (frame, pending values, radio cycle of the
        write's completion) for the model."""
        await self.write(regs.stream_reg(stream, regs.SWITCH), regs.SWITCH_ARM | frame & 0xFFFF, refused=refused)
        if not refused:
            pending = self.pending.get(stream, PendingConfig())
            self.switches.setdefault(stream, []).append((frame & 0xFFFF, pending, self.radio_cycle()))

    async def frame_now(self):
        return await self.read(regs.FRAME_NOW) & 0xFFFF

    async def start_pulses(self, lead_cycles=200, count=None):
        first = self.radio_cycle() + lead_cycles
        self.timing.start(first, self.period, count)
        return first

    # Traffic
    def send(self, port, packet, bad_fcs=False, tag=None):
        data = bytes(packet)
        self.sent.append((port, packet, bad_fcs, tag))
        self.macs[port].send_nowait(MacFrame(data, bad_fcs, tag))

    async def send_at(self, schedule):
        """schedule: (radio cycle, port, packet, bad_fcs) in any order; each is queued at its cycle."""
        for cycle, port, packet, bad_fcs in sorted(schedule, key=lambda item: item[0]):
            await self.wait_radio(cycle)
            self.send(port, packet, bad_fcs)

    async def drain(self, extra_cycles=400):
        while any(mac.active or not mac.queue.empty() or not mac.stream.empty() for mac in self.macs):
            await self.clocks(16)
        await self.clocks(extra_cycles)

    def write_pcap(self, name):
        if self.sent:
            write_pcap(Path.cwd() / name, [packet for _, packet, _, _ in self.sent])

    # Checks
    def errors(self):
        return self.apb_errors + self.mac_monitor.errors + self.duc.errors

    # Model
    def model(self, until=None, arrivals=None):
        model = BbyModel(self.period)
        for (port, entry), (eaxc_id, stream, valid) in self.eaxc.items():
            model.set_eaxc(port, entry, eaxc_id, stream, valid)
        for coef_set, taps in self.coefs.items():
            model.set_coefficients(coef_set, taps)
        for stream, (cfg, when) in self.streams.items():
            model.enable(stream, cfg, when)
        for stream, when in self.stops.items():
            model.stop(stream, when)
        for stream, arms in self.switches.items():
            for frame, pending, when in arms:
                model.arm_switch(stream, frame, pending, when)
        for when in self.radio_resets:
            model.radio_reset(when)
        for when, enabled in self.reassembly:
            model.set_reassembly(enabled, when)
        for when, cycles in self.reassembly_timeouts:
            model.set_reassembly_timeout(cycles, when)
        for cycle in self.timing.pulses:
            model.pulse(cycle)
        for arrival in self.mac_monitor.arrivals if arrivals is None else arrivals:
            model.add_frame(arrival.port, arrival.data, arrival.bad_fcs, arrival.time)
        return model.run(until=self.radio_cycle() if until is None else until)
