# Timing unit: frame pulses and ToD on the radio clock

import cocotb
from cocotb.triggers import Timer
from cocotb.utils import get_sim_time

NS_PER_CYCLE = 1e9 / 491.52e6


class TimingUnit:
    """Drives one-cycle frame pulses every `period` radio cycles and keeps a log of them."""

    def __init__(self, dut, radio_period_ps, origin_ps):
        self.dut = dut
        self.radio_period_ps = radio_period_ps
        self.origin_ps = origin_ps
        self.period = None
        self.pulses = []
        self.tod = []
        self._task = None
        dut.frame_pulse_i.value = 0
        dut.tod_sec_i.value = 0
        dut.tod_nsec_i.value = 0


    def tod_at(self, cycle):
        total_ns = int(round(cycle * NS_PER_CYCLE)) + 0x1_2345_6789 * 10 ** 9
        return total_ns // 10 ** 9, total_ns % 10 ** 9

    async def _at_cycle(self, cycle, fraction=0.5):
        target = self.origin_ps + int((cycle + fraction) * self.radio_period_ps)
        now = int(get_sim_time("ps"))
        if target > now:
            await Timer(target - now, "ps")

    async def _run(self, first, count):
        cycle = first
        sent = 0
        while count is None or sent < count:
            # set up half a cycle before the edge that samples the pulse
            await self._at_cycle(cycle - 1)
            sec, nsec = self.tod_at(cycle)
            self.dut.tod_sec_i.value = sec
            self.dut.tod_nsec_i.value = nsec
            self.dut.frame_pulse_i.value = 1
            self.pulses.append(cycle)
            self.tod.append((cycle, sec, nsec))
            await self._at_cycle(cycle)
            self.dut.frame_pulse_i.value = 0
            cycle += self.period
            sent += 1

    def start(self, first, period, count=None):
        self.period = period
        self.stop()
        self._task = cocotb.start_soon(self._run(first, count))

    def schedule(self, cycles, then_every=None):
        """Pulses on the given radio cycles, in order, then every then_every cycles after the last one.
        Two neighbouring cycles give two pulses, one cycle each."""
        self.stop()
        self._task = cocotb.start_soon(self._run_list(list(cycles), then_every))

    async def _run_list(self, cycles, then_every):
        for cycle in cycles:
            await self._at_cycle(cycle - 1)
            sec, nsec = self.tod_at(cycle)
            self.dut.tod_sec_i.value = sec
            self.dut.tod_nsec_i.value = nsec
            self.dut.frame_pulse_i.value = 1
            self.pulses.append(cycle)
            self.tod.append((cycle, sec, nsec))
            await self._at_cycle(cycle)
            self.dut.frame_pulse_i.value = 0
        if then_every:
            self.period = then_every
            await self._run(cycles[-1] + then_every, None)

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None
            self.dut.frame_pulse_i.value = 0

    def next_pulse(self, after):
        later = [p for p in self.pulses if p > after]
        if later:
            return later[0]
        last = self.pulses[-1]
        return last + ((after - last) // self.period + 1) * self.period
