# MAC side of the two 64-bit AXI4-Stream ports

from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, First, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotb_bus.bus import Bus
from cocotbext.eth.eth_mac import AxiStreamTransaction, EthMacFrame, EthMacRx

LINE_RATE = 25e9
PREAMBLE_BYTES = 8
# IFG plus the FCS, which the MAC strips but still spends line time on
GAP_BYTES = 12 + 4
# The port takes beats from the fourth clock edge after the packet reset is released
READY_EDGES = 4


def mac_bus(dut, port):
    names = {sig: f"{sig}_i" for sig in ("tdata", "tkeep", "tlast", "tuser", "tvalid")}
    # tready is left off the bus on purpose, because a MAC cannot be held off
    return Bus(dut, f"mac{port}", names)


class MacFrame(EthMacFrame):
    def __init__(self, data, bad_fcs=False, tag=None):
        super().__init__(bytes(data))
        self.bad_fcs = bad_fcs
        self.tag = tag


class MacSource(EthMacRx):
    """Sends frames at the 25GbE line rate, with the FCS verdict in tuser on the last beat."""

    def __init__(self, dut, port, clock, speed=LINE_RATE):
        super().__init__(mac_bus(dut, port), clock, speed=speed, ifg=GAP_BYTES)

    async def send(self, frame):
        await self.queue.put(frame)
        self.idle_event.clear()
        self.queue_occupancy_bytes += len(frame)
        self.queue_occupancy_frames += 1

    def send_nowait(self, frame):
        self.queue.put_nowait(frame)
        self.idle_event.clear()
        self.queue_occupancy_bytes += len(frame)
        self.queue_occupancy_frames += 1

    def send_first(self, packet, bad_fcs=False):
        """Queue a frame whose first beat goes out on the next clock edge, without preamble time."""
        frame = MacFrame(bytes(packet), bad_fcs)
        frame.no_preamble = True
        self.send_nowait(frame)

    def _beat_time(self, byte_count):
        return int(self.time_scale * byte_count * 8 // self.speed)

    async def _run(self):
        while True:
            frame = await self.queue.get()
            self.dequeue_event.set()
            self.queue_occupancy_bytes -= len(frame)
            self.queue_occupancy_frames -= 1
            self.current_frame = frame
            self.active = True
            frame.sim_time_start = get_sim_time()
            if not getattr(frame, "no_preamble", False):
                await Timer(self._beat_time(PREAMBLE_BYTES), "step")

            data = frame.data
            for start in range(0, len(data), self.byte_lanes):
                chunk = data[start:start + self.byte_lanes]
                last = start + self.byte_lanes >= len(data)
                beat = AxiStreamTransaction()
                beat.tdata = int.from_bytes(chunk, "little")
                beat.tkeep = (1 << len(chunk)) - 1
                beat.tlast = int(last)
                beat.tuser = int(last and frame.bad_fcs)
                await self.stream.send(beat)
                await Timer(self._beat_time(len(chunk)), "step")

            frame.sim_time_end = get_sim_time()
            frame.handle_tx_complete()
            self.current_frame = None
            await Timer(self._beat_time(self.ifg), "step")
            self.active = False
            if self.queue.empty():
                self.idle_event.set()


@dataclass
class Arrival:
    port: int
    data: bytes
    bad_fcs: bool
    time: int
    lost_beats: int = 0


class MacMonitor:
    """Collects what each port accepted, stamps the last beat, and checks that tready stays high."""

    def __init__(self, dut, clock, reset, stamp):
        self.dut = dut
        self.clock = clock
        self.reset = reset
        self.stamp = stamp
        self.arrivals = []
        self.errors = []
        self.beats = [0, 0]
        self._ports = [
            (getattr(dut, f"mac{p}_tvalid_i"), getattr(dut, f"mac{p}_tready_o"), getattr(dut, f"mac{p}_tdata_i"),
             getattr(dut, f"mac{p}_tkeep_i"), getattr(dut, f"mac{p}_tlast_i"), getattr(dut, f"mac{p}_tuser_i"))
            for p in range(2)]
        self._partial = [bytearray(), bytearray()]
        self._lost = [0, 0]
        self._edges_out_of_reset = 0
        cocotb.start_soon(self._count_reset_edges())
        cocotb.start_soon(self._run())
        for port in range(2):
            cocotb.start_soon(self._watch_ready(port))

    async def _count_reset_edges(self):
        # Count only the first few edges after each release: a coroutine per clock edge cost more than the design
        edge = RisingEdge(self.clock)
        reset_raw = self.reset._handle
        while True:
            if reset_raw.get_signal_val_binstr() != "1":
                self._edges_out_of_reset = 0
                await RisingEdge(self.reset)
                continue
            if self._edges_out_of_reset >= READY_EDGES:
                await FallingEdge(self.reset)
                self._edges_out_of_reset = 0
                continue
            await edge
            if reset_raw.get_signal_val_binstr() == "1":
                self._edges_out_of_reset += 1
            else:
                self._edges_out_of_reset = 0

    async def _watch_ready(self, port):
        ready = self._ports[port][1]
        while True:
            await FallingEdge(ready)
            if self.reset.value == 1:
                self.errors.append(f"port {port}: tready fell out of reset at {get_sim_time('ns'):.1f} ns")

    async def _run(self):
        # Raw handle reads, as in the up-converter monitor
        edge = RisingEdge(self.clock)
        valid_triggers = First(RisingEdge(self._ports[0][0]), RisingEdge(self._ports[1][0]))
        raw = [tuple(signal._handle for signal in port) for port in self._ports]
        reset_raw = self.reset._handle
        while True:
            if all(port[0].get_signal_val_binstr() != "1" for port in raw):
                await valid_triggers
                continue
            await edge
            for port, (valid, ready, data, keep, last, user) in enumerate(raw):
                if valid.get_signal_val_binstr() != "1":
                    continue
                if ready.get_signal_val_binstr() != "1":
                    self._lost[port] += 1
                    if reset_raw.get_signal_val_binstr() == "1" and self._edges_out_of_reset >= READY_EDGES:
                        self.errors.append(f"port {port}: beat refused out of reset at {get_sim_time('ns'):.1f} ns")
                    continue
                self.beats[port] += 1
                keep_value = int(keep.get_signal_val_binstr(), 2)
                width = bin(keep_value).count("1")
                self._partial[port] += int(data.get_signal_val_binstr(), 2).to_bytes(8, "little")[:width]
                if last.get_signal_val_binstr() == "1":
                    self.arrivals.append(Arrival(port, bytes(self._partial[port]),
                                                 user.get_signal_val_binstr() == "1", self.stamp(), self._lost[port]))
                    self._partial[port] = bytearray()
                    self._lost[port] = 0


class BeatDriver:
    """Drives whole frames back to back at one beat per clock, bypassing the line-rate source.

    The line-rate source of the same port must be idle while this one sends.
    """

    def __init__(self, dut, port, clock):
        self.clock = clock
        self.signals = [getattr(dut, f"mac{port}_{name}_i") for name in ("tdata", "tkeep", "tlast", "tuser", "tvalid")]
        self.frames = []
        self.task = None
        self.sent = 0

    def send(self, data, bad_fcs=False):
        self.frames.append((bytes(data), bad_fcs))
        if self.task is None or self.task.done():
            self.task = cocotb.start_soon(self._run())

    @property
    def busy(self):
        return bool(self.frames) or (self.task is not None and not self.task.done())

    async def _run(self):
        tdata, tkeep, tlast, tuser, tvalid = self.signals
        edge = RisingEdge(self.clock)
        await edge
        while self.frames:
            data, bad_fcs = self.frames.pop(0)
            for start in range(0, len(data), 8):
                chunk = data[start:start + 8]
                last = start + 8 >= len(data)
                tdata.value = int.from_bytes(chunk, "little")
                tkeep.value = (1 << len(chunk)) - 1
                tlast.value = int(last)
                tuser.value = int(last and bad_fcs)
                tvalid.value = 1
                await edge
            self.sent += 1
        tvalid.value = 0
        tlast.value = 0
        tuser.value = 0
