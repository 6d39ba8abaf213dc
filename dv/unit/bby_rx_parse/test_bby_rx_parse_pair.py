"""Both MAC-port parsers at line rate together, each checked against the reference model."""
import random

import cocotb
from cocotb.triggers import Combine

from rx_bench import CELL_COUNT, PortView, Bench, Ready, run_bench
from rx_frames import build, first_fragment, later_fragment


def minimum_fragment(rng, number):
    """A fragment that fits a 60-byte frame, later fragments of one byte most often."""
    vlan = bool(rng.getrandbits(1))
    if number % 4 == 1:
        return first_fragment(rng, 0x0202, 1, 1200, rng.randint(1, 18 if vlan else 22), vlan=vlan)
    size = rng.choice((1, 1, 1, 2, 30 if vlan else 34))
    return later_fragment(rng, 0x0101, size, subsequence=rng.randint(1, 31),
                          e_bit=rng.getrandbits(1), vlan=vlan)


@cocotb.test()
async def test_min_fragments_both_ports(dut):
    """Minimum fragments back to back on both ports, with the slowest neighbours allowed."""
    rng = random.Random(61)
    benches = []
    for port in (0, 1):
        benches.append(Bench(PortView(dut, f"p{port}_"), seed=61 + port, reassembly=True,
                             cells=range(port, CELL_COUNT, 2),
                             write_ready=Ready(rng, period=4),
                             desc_ready=Ready(rng, 0.1, max_low=7),
                             drop_ready=Ready(rng, 0.1, max_low=7)))
    await benches[0].start(others=benches[1:])
    for number in range(400):
        for bench in benches:
            message = minimum_fragment(rng, number)
            prediction = bench.send(build(message, rng), bad_fcs=rng.random() < 0.05)
            assert len(bench.frames[-1]) == 60, len(bench.frames[-1])
            assert prediction.outcome in (0, 1), prediction.reasons
    runs = [cocotb.start_soon(run_bench(bench, 1200)) for bench in benches]
    await Combine(*runs)
    for run in runs:
        run.result()
    for port, bench in enumerate(benches):
        dut._log.info(f"port {port}: {bench.descs} descriptors, {bench.drops} drops")
        assert bench.descs >= 360, bench.descs
        assert len(set(bench.last_beat_cycle)) == 400
    # Every frame of both ports went in at one beat per cycle, with no idle cycle between
    for bench in benches:
        starts = bench.first_beat_cycles
        assert all(later - earlier == 8 for earlier, later in zip(starts, starts[1:])), starts[:20]
