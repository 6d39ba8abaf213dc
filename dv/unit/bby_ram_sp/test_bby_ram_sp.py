"""Random reads and writes of bby_ram_sp checked against a dictionary."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, with_timeout

READ_LATENCY = 2


def parameters(dut):
    return int(dut.DEPTH.value), int(dut.WIDTH.value)


async def reset(dut):
    dut.rst_ni.value = 0
    dut.en_i.value = 0
    dut.we_i.value = 0
    dut.addr_i.value = 0
    dut.wdata_i.value = 0
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)


async def drive(dut, operations):
    """Apply (kind, address, data) per cycle and check every read at the fixed latency."""
    depth, width = parameters(dut)
    model = {}
    pending = [None] * READ_LATENCY
    checked = 0
    for kind, address, data in operations + [("idle", 0, 0)] * READ_LATENCY:
        dut.en_i.value = int(kind in ("read", "write"))
        dut.we_i.value = int(kind in ("write", "stray"))
        dut.addr_i.value = address
        dut.wdata_i.value = data
        expected = None
        if kind == "read":
            expected = (address, model.get(address))
        elif kind == "write":
            model[address] = data
        await RisingEdge(dut.clk_i)
        pending.append(expected)
        due = pending.pop(0)
        if due is not None and due[1] is not None:
            got = dut.rdata_o.value
            assert got.is_resolvable, f"read of {due[0]:#x} gave {got}"
            assert int(got) == due[1], f"read of {due[0]:#x} gave {int(got):#x}, expected {due[1]:#x}"
            checked += 1
    return checked


@cocotb.test()
async def random_access(dut):
    """Random mix over the whole address range, with read-after-write back to back."""
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await reset(dut)
    depth, width = parameters(dut)
    rng = random.Random(int(cocotb.RANDOM_SEED))
    hot = [rng.randrange(depth) for _ in range(32)] + [0, depth - 1]
    written = []
    operations = []
    for _ in range(6000):
        roll = rng.random()
        address = rng.choice(hot) if rng.random() < 0.5 else rng.randrange(depth)
        if roll < 0.45:
            operations.append(("write", address, rng.getrandbits(width)))
            written.append(address)
        elif roll < 0.9 and written:
            operations.append(("read", rng.choice(written[-64:] + hot), 0))
        else:
            operations.append(("idle", 0, 0))
    checked = await with_timeout(drive(dut, operations), 200, "us")
    assert checked > 1000, f"only {checked} reads were checked"


@cocotb.test()
async def every_tile(dut):
    """Distinct data in the first and last word of every macro row, read back after all writes."""
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await reset(dut)
    depth, width = parameters(dut)
    rng = random.Random(int(cocotb.RANDOM_SEED) + 1)
    addresses = sorted({a for base in range(0, depth, 256) for a in (base, base + 255, base + 128)})
    addresses = [a for a in addresses if a < depth]
    data = {a: rng.getrandbits(width) | (1 << (width - 1)) for a in addresses}
    operations = [("write", a, data[a]) for a in addresses]
    operations += [("read", a, 0) for a in addresses]
    operations += [("read", a, 0) for a in reversed(addresses)]
    checked = await with_timeout(drive(dut, operations), 200, "us")
    assert checked == 2 * len(addresses)


@cocotb.test()
async def full_rate_rows(dut):
    """An access every cycle, alternating between macro rows, with stray write enables.

    A write enable without the request ("stray") must write nothing.
    """
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await reset(dut)
    depth, width = parameters(dut)
    rng = random.Random(int(cocotb.RANDOM_SEED) + 2)
    half = max(depth // 2, 1)
    operations = []
    written = []
    for cycle in range(4000):
        address = (rng.randrange(half) + (half if cycle % 2 else 0)) % depth
        roll = rng.random()
        if roll < 0.4 or not written:
            operations.append(("write", address, rng.getrandbits(width)))
            written.append(address)
        elif roll < 0.9:
            operations.append(("read", rng.choice(written[-8:]), 0))
        else:
            operations.append(("stray", rng.choice(written[-8:]), rng.getrandbits(width)))
    checked = await with_timeout(drive(dut, operations), 200, "us")
    assert checked > 1500, f"only {checked} reads were checked"
