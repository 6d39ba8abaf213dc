# Up-converter monitor: every strobe with its radio cycle

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

NUM_STREAMS = 8


def _signed16(value):
    return value - 0x10000 if value & 0x8000 else value


class DucMonitor:
    def __init__(self, dut, radio_period_ps, origin_ps, reset_radio, reset_pkt):
        self.dut = dut
        self.radio_period_ps = radio_period_ps
        self.origin_ps = origin_ps
        self.reset_radio = reset_radio
        self.reset_pkt = reset_pkt
        self.samples = [[] for _ in range(NUM_STREAMS)]
        self.errors = []
        self.last_strobe = 0
        self.strobes = 0
        self._pkt_reset_since = None
        cocotb.start_soon(self._run())

    def clear(self, stream=None):
        for s in range(NUM_STREAMS) if stream is None else [stream]:
            self.samples[s] = []

    async def _run(self):
        # Raw handle reads: the object interface costs several times more than the simulator per cycle.
        clock = self.dut.clk_radio_i
        valid_raw = self.dut.duc_valid_o._handle
        i_raw, q_raw = self.dut.duc_i_o._handle, self.dut.duc_q_o._handle
        radio_raw, pkt_raw = self.reset_radio._handle, self.reset_pkt._handle
        period = self.radio_period_ps
        origin = self.origin_ps
        edge = RisingEdge(clock)
        change = self.dut.duc_valid_o.value_change
        while True:
            await edge
            bits = valid_raw.get_signal_val_binstr()
            if bits == "00000000":
                if self._pkt_reset_since is not None and pkt_raw.get_signal_val_binstr() == "1":
                    self._pkt_reset_since = None
                # sleep through idle stretches; the value set after an edge is sampled on the next one
                if valid_raw.get_signal_val_binstr() == "00000000":
                    await change
                continue
            cycle = (int(get_sim_time("ps")) - origin) // period
            in_radio_reset = radio_raw.get_signal_val_binstr() != "1"
            in_pkt_reset = pkt_raw.get_signal_val_binstr() != "1"
            if in_pkt_reset and self._pkt_reset_since is None:
                self._pkt_reset_since = cycle
            elif not in_pkt_reset:
                self._pkt_reset_since = None
            if bits.strip("01"):
                if not in_radio_reset and not in_pkt_reset:
                    self.errors.append(f"duc_valid_o is {bits} at cycle {cycle}")
                continue
            valid = int(bits, 2)
            if in_radio_reset:
                self.errors.append(f"strobe {valid:#04x} during radio reset at cycle {cycle}")
            if self._pkt_reset_since is not None and cycle - self._pkt_reset_since > 4:
                self.errors.append(f"strobe {valid:#04x} four cycles into a packet reset at cycle {cycle}")
            i_bits, q_bits = i_raw.get_signal_val_binstr(), q_raw.get_signal_val_binstr()
            for s in range(NUM_STREAMS):
                if valid >> s & 1:
                    low = len(i_bits) - 16 * s
                    i_value = int(i_bits[low - 16:low], 2) if not i_bits[low - 16:low].strip("01") else None
                    q_value = int(q_bits[low - 16:low], 2) if not q_bits[low - 16:low].strip("01") else None
                    if i_value is None or q_value is None:
                        self.errors.append(f"stream {s} strobed an unknown sample at cycle {cycle}")
                        continue
                    self.samples[s].append((cycle, _signed16(i_value), _signed16(q_value)))
            self.last_strobe = cycle
            self.strobes += 1
