"""Unit tests of the MAC-port parser against the reference model."""
import random

import cocotb
from cocotb.triggers import ClockCycles

from rx_bench import OUTCOME_LATENCY_MAX, PC_ID_OF_PACKING, UNKNOWN_PC_ID, Bench, Ready, run_bench
from rx_frames import (build, first_fragment, later_fragment, max_count, random_message,
                       random_samples, split)
from rx_model import (ACCEPTED, BAD_FCS, FRAGMENTED, MALFORMED, NOT_ECPRI, SHIFT_MAX,
                      UNKNOWN_EAXC)

# A descriptor with its writes done leaves a cycle after the frame's outcome
DESC_LATENCY_MAX = OUTCOME_LATENCY_MAX + 1


def good(stream_packing, vlan, rng, count=None, **changes):
    message = random_message(rng, PC_ID_OF_PACKING[stream_packing], stream_packing, vlan=vlan,
                             small=True)
    if count is not None:
        message.count = count
    for name, value in changes.items():
        setattr(message, name, value)
    return message


def directed_cases(rng, vlan):
    """Frames for every outcome cause, each with the outcome the specification gives."""
    cases = []

    def add(outcome, message, bad_fcs=False, frame=None):
        cases.append((outcome, frame if frame is not None else build(message, rng), bad_fcs))

    for packing in (0, 1, 2):
        add(ACCEPTED, good(packing, vlan, rng))
    add(BAD_FCS, good(0, vlan, rng), bad_fcs=True)
    add(BAD_FCS, good(0, vlan, rng, ethertype=0x0800), bad_fcs=True)

    # Not eCPRI
    add(NOT_ECPRI, good(0, vlan, rng, ethertype=0x0800))
    add(NOT_ECPRI, None, frame=bytes(rng.getrandbits(8) for _ in range(13)))
    add(NOT_ECPRI, None, frame=bytes(12) + bytes([0x81, 0x00, 0x00, 0x05]))
    add(NOT_ECPRI, good(0, vlan, rng, ethertype=0xAEFF))

    # Malformed header fields
    add(MALFORMED, good(0, vlan, rng, revision=2))
    add(MALFORMED, good(0, vlan, rng, concatenated=1))
    add(MALFORMED, good(0, vlan, rng, message_type=2))
    add(MALFORMED, good(0, vlan, rng, index=0x01000000))
    add(MALFORMED, good(0, vlan, rng, count=0, samples=b""))
    add(MALFORMED, good(0, vlan, rng, packing=3, samples=bytes(16)))
    add(MALFORMED, good(1, vlan, rng, packing=0, samples=bytes(48), count=12))
    add(MALFORMED, good(1, vlan, rng, count=13, samples=bytes(31)))
    add(MALFORMED, good(2, vlan, rng, count=18, samples=bytes(56)))
    add(MALFORMED, good(0, vlan, rng, count=3, payload_size=20 + 16))
    # Lengths
    add(MALFORMED, good(0, vlan, rng, count=20, trailer=bytes(4)))
    add(MALFORMED, good(0, vlan, rng, count=20, truncate=(18 if vlan else 14) + 24 + 70))
    add(MALFORMED, good(0, vlan, rng, count=3, truncate=(18 if vlan else 14) + 10, pad=False))
    add(MALFORMED, good(0, vlan, rng, count=2, trailer=bytes(30)))
    add(MALFORMED, good(0, vlan, rng, count=max_count(0, vlan) + 1))
    big = max_count(1, vlan) + 12
    add(MALFORMED, good(1, vlan, rng, count=big, samples=random_samples(rng, big, 1)))
    # Shifts
    for packing in (1, 2):
        samples = random_samples(rng, 36, packing, bad_group=2)
        add(MALFORMED, good(packing, vlan, rng, count=36, samples=samples))
        samples = random_samples(rng, 12, packing, bad_group=0)
        add(MALFORMED, good(packing, vlan, rng, count=12, samples=samples))

    # Shift limits exactly
    for packing, limit in ((1, 7), (2, 4)):
        samples = random_samples(rng, 24, packing, bad_group=1, shift=limit)
        add(ACCEPTED, good(packing, vlan, rng, count=24, samples=samples))
        samples = random_samples(rng, 24, packing, bad_group=1, shift=limit + 1)
        add(MALFORMED, good(packing, vlan, rng, count=24, samples=samples))
    # A 60-byte frame that cuts the message short is not padding
    add(MALFORMED, good(0, vlan, rng, count=6 if vlan else 7, truncate=60))
    add(ACCEPTED, good(0, vlan, rng, count=4 if vlan else 5))
    # Jumbo frame whose sizes agree
    add(MALFORMED, good(0, vlan, rng, count=2000))

    # Fragments, unknown eAxC and precedence between them
    add(FRAGMENTED, good(0, vlan, rng, e_bit=0))
    add(FRAGMENTED, good(0, vlan, rng, subsequence=3))
    add(UNKNOWN_EAXC, good(0, vlan, rng, pc_id=UNKNOWN_PC_ID))
    add(UNKNOWN_EAXC, good(0, vlan, rng, pc_id=0x0000))
    add(FRAGMENTED, good(0, vlan, rng, e_bit=0, pc_id=UNKNOWN_PC_ID))
    add(MALFORMED, good(0, vlan, rng, e_bit=0, revision=3))
    add(MALFORMED, good(0, vlan, rng, pc_id=UNKNOWN_PC_ID, packing=3, samples=bytes(8)))
    samples = random_samples(rng, 24, 1, bad_group=1)
    add(MALFORMED, good(1, vlan, rng, count=24, samples=samples, e_bit=0, pc_id=UNKNOWN_PC_ID))
    add(ACCEPTED, good(0, vlan, rng, count=1))
    add(ACCEPTED, good(0, vlan, rng, count=1, pad=False))
    add(ACCEPTED, good(0, vlan, rng, count=2, pad=False))
    add(ACCEPTED, good(0, vlan, rng, count=5))
    return cases


async def send_and_check(bench, cases, timeout_us=400):
    for outcome, frame, bad_fcs in cases:
        prediction = bench.send(frame, bad_fcs)
        assert prediction.outcome == outcome, (
            f"model gives {prediction.outcome} {prediction.reasons}, the case expects {outcome}")
    return await run_bench(bench, timeout_us)


@cocotb.test()
async def test_outcome_causes(dut):
    """Every outcome cause, with and without a VLAN tag, with backpressure."""
    rng = random.Random(11)
    bench = Bench(dut, seed=11, gap=0.1)
    await bench.start()
    cases = directed_cases(rng, vlan=False) + directed_cases(rng, vlan=True)
    tally = await send_and_check(bench, cases)
    dut._log.info(f"outcomes {tally}")
    assert len(tally) == 6, f"not every outcome seen: {tally}"


@cocotb.test()
async def test_packings(dut):
    """All three packings and every size class, tagged and untagged."""
    rng = random.Random(12)
    bench = Bench(dut, seed=12)
    await bench.start()
    for packing in (0, 1, 2):
        for vlan in (False, True):
            counts = [1, 2, 12, 16, 17, 100] if packing == 0 else [12, 24, 60, 120, 228, 336]
            for count in counts:
                bench.send(build(good(packing, vlan, rng, count=count), rng))
    await run_bench(bench, 400)
    assert bench.descs == 36


@cocotb.test()
async def test_mtu_frames(dut):
    """Frames whose Ethernet payload is 1,500 bytes or just under."""
    rng = random.Random(13)
    bench = Bench(dut, seed=13, gap=0.05)
    await bench.start()
    for packing in (0, 1, 2):
        for vlan in (False, True):
            count = max_count(packing, vlan)
            frame = build(good(packing, vlan, rng, count=count), rng)
            bench.send(frame)
    await run_bench(bench, 400)
    assert bench.descs == 6


@cocotb.test()
async def test_min_back_to_back(dut):
    """Minimum frames at one beat per cycle, with the slowest write port allowed."""
    rng = random.Random(14)
    bench = Bench(dut, seed=14, write_ready=Ready(rng, period=4),
                  desc_ready=Ready(rng, 0.3, max_low=3), drop_ready=Ready(rng, 0.3, max_low=3))
    await bench.start()
    for number in range(120):
        packing = number % 3 if number % 5 else 0
        vlan = bool(number & 1)
        count = 12 if packing else rng.randint(1, 4 if vlan else 5)
        message = good(packing, vlan, rng, count=count)
        if packing:
            message.packing = packing
        if number % 7 == 3:
            message.pc_id = UNKNOWN_PC_ID
        bench.send(build(message, rng), bad_fcs=number % 11 == 5)
    await run_bench(bench, 400)


@cocotb.test()
async def test_short_frames_back_to_back(dut):
    """Runts, cut headers and minimum frames with no idle cycle between them."""
    rng = random.Random(18)
    bench = Bench(dut, seed=18, write_ready=Ready(rng, period=4))
    await bench.start()
    for _ in range(200):
        packing = rng.choice((0, 0, 1, 2))
        message = good(packing, rng.random() < 0.5, rng, count=None)
        draw = rng.random()
        if draw < 0.4:
            message.truncate = rng.randint(1, 48)
            message.pad = False
        elif draw < 0.7 and packing == 0:
            # Exact-length runts, whose last word may come only with the end token
            message.count = rng.randint(1, 3)
            message.pad = False
        bench.send(build(message, rng), bad_fcs=rng.random() < 0.05)
    await run_bench(bench, 400)


@cocotb.test()
async def test_reset_midway(dut):
    """A reset in the middle of a frame, then clean traffic again."""
    rng = random.Random(19)
    bench = Bench(dut, seed=19, gap=0.05)
    await bench.start()
    for _ in range(30):
        packing = rng.choice((0, 1, 2))
        bench.send(build(random_message(rng, PC_ID_OF_PACKING[packing], packing), rng))
    await ClockCycles(dut.clk_i, rng.randint(300, 600))
    assert bench.beats, "traffic ended before the reset"
    kept = await bench.reset_midway()
    dut._log.info(f"reset after {kept} outcomes")
    for _ in range(30):
        packing = rng.choice((0, 1, 2))
        bench.send(build(random_message(rng, PC_ID_OF_PACKING[packing], packing), rng))
    tally = await run_bench(bench, 400)
    assert tally.get("accepted", 0) >= 30, tally


@cocotb.test()
async def test_two_cell_bursts(dut):
    """Frames that end with a full and a partial cell close together, back to back."""
    rng = random.Random(15)
    bench = Bench(dut, seed=15, write_ready=Ready(rng, period=4))
    await bench.start()
    for number in range(60):
        vlan = bool(number & 1)
        count = rng.choice([17, 18, 33, 34, 49, 50])
        bench.send(build(good(0, vlan, rng, count=count), rng))
    await run_bench(bench, 400)


@cocotb.test()
async def test_no_cell(dut):
    """The free list runs dry part way through a frame and stays dry."""
    rng = random.Random(16)
    bench = Bench(dut, seed=16, supply=7)
    await bench.start()
    bench.send(build(good(0, False, rng, count=40), rng))
    bench.send(build(good(0, True, rng, count=40), rng), bad_fcs=True)
    bench.send(build(good(0, False, rng, count=3, pc_id=UNKNOWN_PC_ID), rng))
    bench.send(build(good(0, True, rng, count=100), rng))
    bench.send(build(good(1, False, rng, count=24), rng))
    bench.send(build(good(2, True, rng, count=12), rng))
    bench.send(build(good(0, True, rng, count=2, e_bit=0), rng))
    tally = await run_bench(bench, 200)
    assert tally.get("no cell") == 3 and tally.get("accepted") == 1, tally


@cocotb.test()
async def test_no_cell_at_start(dut):
    """No free cell at all: every frame that would be stored ends as no cell."""
    rng = random.Random(17)
    bench = Bench(dut, seed=17, supply=0)
    await bench.start()
    for packing in (0, 1, 2):
        for vlan in (False, True):
            bench.send(build(good(packing, vlan, rng), rng))
    bench.send(build(good(0, False, rng), rng), bad_fcs=True)
    tally = await run_bench(bench, 200)
    assert tally.get("no cell") == 6, tally


async def random_mix(dut, seed, frames):
    rng = random.Random(seed)
    bench = Bench(dut, seed=seed, gap=0.1)
    await bench.start()
    for _ in range(frames):
        packing = rng.choice((0, 1, 2))
        message = random_message(rng, PC_ID_OF_PACKING[packing], packing,
                                 small=rng.random() < 0.6)
        bad_fcs = False
        draw = rng.random()
        if draw < 0.05:
            bad_fcs = True
        elif draw < 0.10:
            message.pc_id = rng.choice((UNKNOWN_PC_ID, 0x0404, 0x0505, 0x0606, 0x0707))
        elif draw < 0.13:
            message.e_bit = 0
        elif draw < 0.16:
            message.samples = random_samples(rng, message.count, packing)
            message.count += 1
        elif draw < 0.19:
            message.truncate = rng.randint(1, 90)
            message.pad = False
        elif draw < 0.22 and packing:
            message.samples = random_samples(rng, message.count, packing,
                                             bad_group=rng.randrange(message.count // 12))
        elif draw < 0.24:
            message.ethertype = rng.choice((0x0800, 0x86DD))
        bench.send(build(message, rng), bad_fcs)
    tally = await run_bench(bench, 2000)
    dut._log.info(f"seed {seed}: {tally}")


@cocotb.test()
async def test_random_mix_1(dut):
    """Random mix of good and broken frames, seed 101."""
    await random_mix(dut, 101, 150)


@cocotb.test()
async def test_random_mix_2(dut):
    """Random mix of good and broken frames, seed 202."""
    await random_mix(dut, 202, 150)


@cocotb.test()
async def test_line_rate_accept_and_drop(dut):
    """Frames back to back at one beat per cycle, alternately accepted and dropped whole.

    The neighbours are as slow as the cell manager and the window may be: a
    cell write is taken once every 4 cycles, and a dropped chain or a
    descriptor waits up to 8 cycles.
    """
    rng = random.Random(21)
    bench = Bench(dut, seed=21, write_ready=Ready(rng, period=4),
                  desc_ready=Ready(rng, 0.1, max_low=8), drop_ready=Ready(rng, 0.1, max_low=8))
    await bench.start()
    counts = [5, 17, 18, 33, 34, 5, max_count(0, False), 17, 5, max_count(0, False)]
    for number in range(160):
        count = counts[number % len(counts)]
        bench.send(build(good(0, False, rng, count=count), rng), bad_fcs=number % 2 == 1)
    # Minimum frames, 40 dropped and then 40 accepted, one every 8 cycles
    for number in range(80):
        bench.send(build(good(0, False, rng, count=5), rng), bad_fcs=number < 40)
    tally = await run_bench(bench, 800)
    assert tally.get("accepted", 0) == 120, tally
    assert bench.drops == 120


async def settle(bench, frames, limit=5000):
    """Wait until every frame sent so far has its outcome and no injection is open."""
    for _ in range(limit):
        if len(bench.outcomes) >= frames and bench.open is None and not bench.beats:
            return
        await ClockCycles(bench.dut.clk_i, 1)
    raise AssertionError(f"no outcome for frame {frames - 1} after {limit} cycles")


@cocotb.test()
async def test_inject_flips(dut):
    """Single and double flips into cell 0 and later cells, every word, check bits too."""
    rng = random.Random(31)
    bench = Bench(dut, seed=31, gap=0.02)
    await bench.start()
    # (cell, word, bit_a, bit_b or None for a single flip)
    plan = [(0, 0, 3, None), (0, 1, 127, None), (0, 2, 130, None), (0, 3, 136, None),
            (0, 0, 0, 128), (0, 3, 64, 100), (1, 2, 5, 6), (3, 1, 9, 131), (5, 2, 135, 136),
            (9, 3, 77, None), (17, 0, 128, None), (22, 3, 88, 129), (23, 0, 40, 41)]
    sent = 0
    for number, (cell, word, bit_a, bit_b) in enumerate(plan):
        packing = number % 3
        bench.inject(cell, word, bit_a, bit_b)
        count = max_count(packing, bool(number & 1))
        message = good(packing, bool(number & 1), rng, count=count)
        message.samples = random_samples(rng, count, packing)
        bench.send(build(message, rng))
        sent += 1
        await settle(bench, sent)
    await run_bench(bench, 800)
    kinds = [(record.frame, record.kind) for record in bench.injections]
    assert kinds == [(number, "done") for number in range(len(plan))], kinds


@cocotb.test()
async def test_inject_missed(dut):
    """Cells beyond the frame, frames that store nothing, then a hit again."""
    rng = random.Random(32)
    bench = Bench(dut, seed=32)
    await bench.start()
    cases = [
        ((7, 1, 20, None), build(good(0, False, rng, count=30), rng), "missed"),
        ((0, 0, 20, None), build(good(0, True, rng, ethertype=0x0800), rng), "missed"),
        ((0, 0, 20, 30), bytes(rng.getrandbits(8) for _ in range(13)), "missed"),
        ((0, 2, 1, None), build(good(0, False, rng, pc_id=UNKNOWN_PC_ID), rng), "missed"),
        ((0, 0, 1, None), build(good(0, False, rng, e_bit=0), rng), "missed"),
        ((31, 0, 1, None), build(good(0, True, rng, count=max_count(0, True)), rng), "missed"),
        ((24, 0, 1, None), build(good(0, False, rng, count=max_count(0, False)), rng), "missed"),
        ((1, 3, 99, 136), build(good(0, False, rng, count=40), rng), "done"),
        ((2, 1, 17, None), build(good(0, True, rng, count=32), rng), "missed"),
        ((0, 1, 17, None), build(good(0, False, rng, count=20), rng), "done"),
    ]
    for number, ((cell, word, bit_a, bit_b), frame, _) in enumerate(cases):
        bench.inject(cell, word, bit_a, bit_b)
        bench.send(frame)
        await settle(bench, number + 1)
    await run_bench(bench, 400)
    kinds = [(record.frame, record.kind) for record in bench.injections]
    assert kinds == [(number, kind) for number, (_, _, kind) in enumerate(cases)], kinds


@cocotb.test()
async def test_inject_next_frame(dut):
    """An arm during a frame binds the next one only, and not while an injection is open."""
    rng = random.Random(33)
    bench = Bench(dut, seed=33, arm_while_open=True)
    await bench.start()
    counts = [max_count(0, False), 30, max_count(0, False), 40, 5]
    for count in counts:
        bench.send(build(good(0, False, rng, count=count), rng))
    while not bench.first_beat_cycles:
        await ClockCycles(dut.clk_i, 1)
    await ClockCycles(dut.clk_i, 20)
    # The first one misses at the end of frame 1, while frame 2 has already
    # started. The second stays armed all along and must wait for frame 3.
    bench.inject(30, 0, 4, None)
    bench.inject(1, 2, 60, 61)
    await run_bench(bench, 400)
    kinds = [(record.frame, record.kind) for record in bench.injections]
    assert kinds == [(1, "missed"), (3, "done")], kinds


@cocotb.test()
async def test_inject_line_rate(dut):
    """Injections armed back to back on frames at line rate, accepted and dropped."""
    rng = random.Random(34)
    bench = Bench(dut, seed=34, write_ready=Ready(rng, period=4), arm_while_open=True)
    await bench.start()
    for _ in range(40):
        cell = rng.choice((0, 0, 1, 2, rng.randrange(24), 31))
        bit_a = rng.randrange(137)
        bit_b = rng.choice((None, (bit_a + 1 + rng.randrange(136)) % 137))
        bench.inject(cell, rng.randrange(4), bit_a, bit_b)
    for number in range(300):
        packing = rng.choice((0, 0, 1, 2))
        message = random_message(rng, PC_ID_OF_PACKING[packing], packing,
                                 small=rng.random() < 0.5)
        draw = rng.random()
        bad_fcs = draw < 0.1
        if 0.1 <= draw < 0.15:
            message.ethertype = 0x0800
        elif 0.15 <= draw < 0.2:
            message.pc_id = UNKNOWN_PC_ID
        elif 0.2 <= draw < 0.25:
            message.truncate = rng.randint(1, 90)
            message.pad = False
        bench.send(build(message, rng), bad_fcs)
    tally = await run_bench(bench, 2000)
    kinds = [record.kind for record in bench.injections]
    dut._log.info(f"{tally}, injections {kinds.count('done')} done, "
                  f"{kinds.count('missed')} missed")
    assert len(kinds) == 40 and kinds.count("done") >= 10 and kinds.count("missed") >= 5, kinds
    doubles = [record for record in bench.injections
               if record.kind == "done" and record.spec["double"]]
    assert doubles, "no double flip made"


# Fragments

def fragment_cuts(rng, size, pieces):
    """Cut offsets that split size sample bytes into pieces of at least one byte."""
    return sorted(rng.sample(range(1, size), pieces - 1))


@cocotb.test()
async def test_fragment_packings(dut):
    """Messages of each packing split into fragments, cut inside samples and groups."""
    rng = random.Random(41)
    bench = Bench(dut, seed=41, gap=0.05, reassembly=True)
    await bench.start()
    sent = 0
    for packing in (0, 1, 2):
        for vlan in (False, True):
            for pieces, count in ((2, 12), (5, 120), (32, 336)):
                message = good(packing, vlan, rng, count=count)
                samples = random_samples(rng, count, packing)
                cuts = fragment_cuts(rng, len(samples), pieces)
                fragments = split(message, cuts, samples)
                # A whole message between two fragments of another
                fragments.insert(1, good(packing, vlan, rng))
                for fragment in fragments:
                    prediction = bench.send(build(fragment, rng))
                    assert prediction.outcome == ACCEPTED, prediction.reasons
                    sent += 1
    await run_bench(bench, 800)
    assert bench.descs == sent


@cocotb.test()
async def test_fragment_count_limit(dut):
    """Fragment 0 takes sample counts up to 8,191, and a larger count is malformed."""
    rng = random.Random(42)
    bench = Bench(dut, seed=42, reassembly=True)
    await bench.start()
    cases = [(0, 1, ACCEPTED), (0, 4095, ACCEPTED), (0, 4096, ACCEPTED), (0, 8191, ACCEPTED),
             (0, 8192, MALFORMED), (0, 12288, MALFORMED), (0, 65535, MALFORMED),
             (1, 8184, ACCEPTED), (2, 8184, ACCEPTED), (1, 8196, MALFORMED),
             (2, 65532, MALFORMED), (1, 8185, MALFORMED), (0, 0, MALFORMED)]
    for vlan in (False, True):
        for packing, count, outcome in cases:
            size = rng.choice((1, 28, 100, 600))
            message = first_fragment(rng, PC_ID_OF_PACKING[packing], packing, count, size,
                                     vlan=vlan)
            prediction = bench.send(build(message, rng))
            assert prediction.outcome == outcome, (count, prediction.reasons)
    await run_bench(bench, 400)
    accepted = sum(outcome == ACCEPTED for _, _, outcome in cases)
    assert bench.descs == 2 * accepted


@cocotb.test()
async def test_fragment_sizes(dut):
    """Fragments of one sample byte and of the most the MTU allows, and one byte too many."""
    rng = random.Random(43)
    bench = Bench(dut, seed=43, gap=0.05, reassembly=True)
    await bench.start()
    cases = []
    for vlan in (False, True):
        for packing in (0, 1, 2):
            pc_id = PC_ID_OF_PACKING[packing]
            count = 8184
            for size, outcome in ((1, ACCEPTED), (1476, ACCEPTED), (1477, MALFORMED)):
                cases.append((first_fragment(rng, pc_id, packing, count, size, vlan=vlan),
                              outcome))
            for size, outcome in ((1, ACCEPTED), (2, ACCEPTED), (8, ACCEPTED), (9, ACCEPTED),
                                  (1492, ACCEPTED), (1493, MALFORMED)):
                cases.append((later_fragment(rng, pc_id, size, subsequence=rng.randint(1, 31),
                                             e_bit=rng.getrandbits(1), vlan=vlan), outcome))
        # Unpadded runts end inside the beat that holds the subsequence
        for size in (1, 2, 3, 7, 10, 30, 37, 38):
            cases.append((later_fragment(rng, 0x0101, size, vlan=vlan, pad=False), ACCEPTED))
        # Lengths that disagree with the payload size
        cases.append((later_fragment(rng, 0x0101, 40, vlan=vlan, trailer=bytes(3)), MALFORMED))
        cases.append((later_fragment(rng, 0x0101, 40, vlan=vlan, payload_size=4 + 41),
                      MALFORMED))
        cases.append((later_fragment(rng, 0x0101, 40, vlan=vlan, truncate=50, pad=False),
                      MALFORMED))
        cases.append((later_fragment(rng, 0x0101, 3, vlan=vlan, trailer=bytes(2), pad=False),
                      MALFORMED))
        cases.append((first_fragment(rng, 0x0101, 0, 300, 40, vlan=vlan, trailer=bytes(1)),
                      MALFORMED))
    await send_and_check(bench, [(outcome, build(message, rng), False) for message, outcome in cases], 800)
    assert bench.descs == sum(outcome == ACCEPTED for _, outcome in cases)


@cocotb.test()
async def test_fragment_subsequence(dut):
    """Subsequences 0 to 31 are fragments, 32 and above are malformed, with E at 0 and 1."""
    rng = random.Random(44)
    bench = Bench(dut, seed=44, reassembly=True)
    await bench.start()
    expected = []
    for vlan in (False, True):
        for subsequence in (1, 2, 30, 31, 32, 33, 64, 127):
            for e_bit in (0, 1):
                outcome = ACCEPTED if subsequence <= 31 else MALFORMED
                message = later_fragment(rng, 0x0202, rng.randint(1, 200),
                                         subsequence=subsequence, e_bit=e_bit, vlan=vlan)
                expected.append((message, outcome))
        # Fragment 0 is the only one with E = 0 and subsequence 0
        expected.append((first_fragment(rng, 0x0303, 2, 120, 50, vlan=vlan), ACCEPTED))
        expected.append((good(2, vlan, rng), ACCEPTED))
    await send_and_check(bench, [(outcome, build(message, rng), False) for message, outcome in expected])
    assert bench.descs == sum(outcome == ACCEPTED for _, outcome in expected)


@cocotb.test()
async def test_fragment_no_sample_byte(dut):
    """A fragment without a sample byte is malformed, padded or not."""
    rng = random.Random(45)
    bench = Bench(dut, seed=45, reassembly=True)
    await bench.start()
    cases = []
    for vlan in (False, True):
        for pad in (True, False):
            cases.append(later_fragment(rng, 0x0101, 0, vlan=vlan, pad=pad))
            cases.append(first_fragment(rng, 0x0101, 0, 100, 0, vlan=vlan, pad=pad))
            # Payload sizes below the header bytes they count
            cases.append(later_fragment(rng, 0x0101, 0, vlan=vlan, pad=pad, payload_size=3))
            cases.append(first_fragment(rng, 0x0101, 0, 100, 0, vlan=vlan, pad=pad,
                                        payload_size=19))
            # A fragment that is not the last, with no sample byte
            cases.append(later_fragment(rng, 0x0101, 0, vlan=vlan, pad=pad, e_bit=0))
    for message in cases:
        prediction = bench.send(build(message, rng))
        assert prediction.outcome == MALFORMED, prediction.reasons
    bench.send(build(later_fragment(rng, 0x0101, 1), rng))
    await run_bench(bench, 400)
    assert bench.descs == 1


def clear_and_set_cases(rng, vlan):
    """Fragments with the outcome REASSEMBLY clear gives and the one it gives when set."""
    cases = []
    for packing in (0, 1, 2):
        pc_id = PC_ID_OF_PACKING[packing]
        count = 24 if packing else 10
        cases.append((first_fragment(rng, pc_id, packing, count, 30, vlan=vlan),
                      FRAGMENTED, ACCEPTED))
        cases.append((later_fragment(rng, pc_id, rng.randint(1, 300), vlan=vlan),
                      FRAGMENTED, ACCEPTED))
        cases.append((good(packing, vlan, rng), ACCEPTED, ACCEPTED))
    cases.append((later_fragment(rng, UNKNOWN_PC_ID, 20, vlan=vlan), FRAGMENTED, UNKNOWN_EAXC))
    cases.append((first_fragment(rng, UNKNOWN_PC_ID, 0, 20, 20, vlan=vlan), FRAGMENTED,
                  UNKNOWN_EAXC))
    cases.append((later_fragment(rng, 0x0101, 20, vlan=vlan, revision=2), MALFORMED, MALFORMED))
    cases.append((later_fragment(rng, 0x0101, 20, vlan=vlan, subsequence=40), MALFORMED,
                  MALFORMED))
    # Old-style fragment with a section header whose count fits its bytes
    cases.append((good(0, vlan, rng, subsequence=3), FRAGMENTED, ACCEPTED))
    # Fragment 0 whose bytes do not match its count: the length is checked only once complete
    cases.append((first_fragment(rng, 0x0101, 0, 100, 40, vlan=vlan), FRAGMENTED, ACCEPTED))
    return cases


@cocotb.test()
async def test_reassembly_clear_and_set(dut):
    """The same fragments dropped as fragmented with REASSEMBLY clear and accepted with it set."""
    rng = random.Random(46)
    bench = Bench(dut, seed=46)
    await bench.start()
    for vlan in (False, True):
        cases = clear_and_set_cases(rng, vlan)
        for reassembly in (False, True):
            bench.reassembly = reassembly
            for message, clear, set_ in cases:
                prediction = bench.send(build(message, rng))
                assert prediction.outcome == (set_ if reassembly else clear), prediction.reasons
    # The bit changing from one frame to the next, back to back
    cases = clear_and_set_cases(rng, False) + clear_and_set_cases(rng, True)
    for number in range(120):
        message, clear, set_ = rng.choice(cases)
        bench.reassembly = bool(rng.getrandbits(1))
        prediction = bench.send(build(message, rng))
        assert prediction.outcome == (set_ if bench.reassembly else clear)
    tally = await run_bench(bench, 800)
    dut._log.info(f"outcomes {tally}")
    assert tally.get("fragmented", 0) >= 40 and tally.get("accepted", 0) >= 60, tally


@cocotb.test()
async def test_fragment_shift_check(dut):
    """BFP shifts are checked in fragment 0 only, up to its last byte."""
    rng = random.Random(47)
    bench = Bench(dut, seed=47, reassembly=True)
    await bench.start()
    cases = []
    for vlan in (False, True):
        for packing, group in ((1, 28), (2, 37)):
            pc_id = PC_ID_OF_PACKING[packing]
            limit = SHIFT_MAX[packing]
            for bad_group, size, outcome in ((0, 1, MALFORMED), (0, 100, MALFORMED),
                                             (3, 3 * group, ACCEPTED),
                                             (2, 2 * group + 1, MALFORMED),
                                             (3, 3 * group + 1, MALFORMED),
                                             (5, 6 * group, MALFORMED),
                                             (10, 6 * group, ACCEPTED)):
                message = first_fragment(rng, pc_id, packing, 1200, size, vlan=vlan)
                data = bytearray(message.samples)
                offset = bad_group * group
                if offset < size:
                    data[offset] = (data[offset] & 0xF0) | rng.randint(limit + 1, 15)
                message.samples = bytes(data)
                cases.append((message, outcome))
            # The shift limit itself passes
            message = first_fragment(rng, pc_id, packing, 120, 4 * group, vlan=vlan)
            data = bytearray(message.samples)
            data[3 * group] = (data[3 * group] & 0xF0) | limit
            message.samples = bytes(data)
            cases.append((message, ACCEPTED))
            # Shift bytes of a later fragment pass whatever they hold
            data = bytes(0x0F if k % 3 == 0 else 0xFF for k in range(rng.randint(1, 400)))
            message = later_fragment(rng, pc_id, 0, vlan=vlan)
            message.samples = data
            cases.append((message, ACCEPTED))
        # A message split just before a group start, bad shift in fragment 1
        samples = bytearray(random_samples(rng, 120, 1))
        samples[2 * 28] = 0x0F
        fragments = split(good(1, vlan, rng, count=120), [2 * 28], bytes(samples))
        cases += [(fragments[0], ACCEPTED), (fragments[1], ACCEPTED)]
        # The same split one byte later puts it in fragment 0
        fragments = split(good(1, vlan, rng, count=120), [2 * 28 + 1], bytes(samples))
        cases += [(fragments[0], MALFORMED), (fragments[1], ACCEPTED)]
    await send_and_check(bench, [(outcome, build(message, rng), False) for message, outcome in cases])
    assert bench.descs == sum(outcome == ACCEPTED for _, outcome in cases)


@cocotb.test()
async def test_fragment_bad_header(dut):
    """Fragment 0 keeps every section header rule but the length, and the common rules hold."""
    rng = random.Random(48)
    bench = Bench(dut, seed=48, gap=0.1, reassembly=True)
    await bench.start()
    cases = []
    for vlan in (False, True):
        def first(pc_id=0x0101, packing=0, **changes):
            message = first_fragment(rng, pc_id, 0, 200, 64, vlan=vlan, **changes)
            message.packing = packing
            return message

        def later(pc_id=0x0101, **changes):
            return later_fragment(rng, pc_id, 64, vlan=vlan, **changes)

        for make in (first, later):
            cases += [(make(revision=2), MALFORMED), (make(concatenated=1), MALFORMED),
                      (make(message_type=5), MALFORMED),
                      (make(pc_id=UNKNOWN_PC_ID), UNKNOWN_EAXC),
                      (make(ethertype=0x0800), NOT_ECPRI), (make(), BAD_FCS),
                      (make(pc_id=UNKNOWN_PC_ID, revision=0), MALFORMED)]
        cases += [(first(index=0x01000000), MALFORMED), (first(index=0x00FFFFFF), ACCEPTED),
                  (first(packing=3), MALFORMED), (first(packing=1), MALFORMED),
                  (first_fragment(rng, 0x0202, 1, 13, 64, vlan=vlan), MALFORMED),
                  (first_fragment(rng, 0x0303, 2, 30, 64, vlan=vlan), MALFORMED),
                  (first_fragment(rng, 0x0202, 2, 24, 64, vlan=vlan), MALFORMED)]
        # Frames cut inside a header
        header = 18 if vlan else 14
        cases += [(first(truncate=header + 20, pad=False), MALFORMED),
                  (first(truncate=header + 23, pad=False), MALFORMED),
                  (later(truncate=header + 7, pad=False), MALFORMED),
                  (later(truncate=header + 5, pad=False), MALFORMED)]
        # Section header rules do not apply to the samples of a later fragment
        cases.append((later_fragment(rng, 0x0202, 64, vlan=vlan,
                                     samples=bytes([0xFF] * 64)), ACCEPTED))
        cases.append((later_fragment(rng, 0x0202, 16, vlan=vlan, samples=bytes(16)), ACCEPTED))
    await send_and_check(bench, [(outcome, build(message, rng), outcome == BAD_FCS) for message, outcome in cases])
    assert bench.descs == sum(outcome == ACCEPTED for _, outcome in cases)


@cocotb.test()
async def test_fragment_line_rate(dut):
    """Minimum fragments back to back at one beat per cycle among two-cell frames.

    Cell writes are taken once every 4 cycles, and a descriptor or a dropped
    chain is taken within 8 cycles of its offer. A one-byte later fragment
    writes its cell 3 cycles after the end of the frame before it.
    """
    rng = random.Random(49)
    bench = Bench(dut, seed=49, write_ready=Ready(rng, period=4), reassembly=True,
                  desc_ready=Ready(rng, 0.1, max_low=7), drop_ready=Ready(rng, 0.1, max_low=7))
    await bench.start()
    for number in range(300):
        vlan = rng.random() < 0.5
        draw = number % 6
        if draw in (0, 2, 4):
            message = later_fragment(rng, 0x0101, rng.choice((1, 1, 2, 8, 9, 30)), vlan=vlan,
                                     subsequence=rng.randint(1, 31), e_bit=rng.getrandbits(1))
        elif draw == 1:
            message = first_fragment(rng, 0x0202, 1, 1200, rng.randint(1, 18 if vlan else 22),
                                     vlan=vlan)
        elif draw == 3:
            message = good(0, vlan, rng, count=rng.choice([17, 18, 33, 34]))
        else:
            message = later_fragment(rng, 0x0303, rng.choice((64, 65, 72, 120, 128)), vlan=vlan)
        bench.send(build(message, rng), bad_fcs=rng.random() < 0.1)
    tally = await run_bench(bench, 1200)
    dut._log.info(f"outcomes {tally}")
    assert tally.get("accepted", 0) >= 240, tally


@cocotb.test()
async def test_fragment_inject(dut):
    """Injected flips land in the named cell of a fragment, as in a message."""
    rng = random.Random(50)
    bench = Bench(dut, seed=50, reassembly=True, gap=0.02)
    await bench.start()
    cases = [
        ((0, 0, 3, None), later_fragment(rng, 0x0101, 1), "done"),
        ((0, 2, 100, 7), later_fragment(rng, 0x0101, 1, vlan=True), "done"),
        ((23, 3, 9, None), later_fragment(rng, 0x0202, 1492), "done"),
        ((22, 1, 130, 131), later_fragment(rng, 0x0303, 1492, vlan=True), "done"),
        ((5, 0, 64, None), first_fragment(rng, 0x0202, 1, 8184, 1476), "done"),
        ((1, 1, 1, None), first_fragment(rng, 0x0101, 0, 100, 64), "missed"),
        ((24, 0, 1, None), later_fragment(rng, 0x0101, 1492), "missed"),
        ((0, 0, 1, None), later_fragment(rng, 0x0101, 30, subsequence=40), "missed"),
        ((2, 3, 136, None), first_fragment(rng, 0x0303, 2, 1200, 200, vlan=True), "done"),
    ]
    for number, ((cell, word, bit_a, bit_b), message, _) in enumerate(cases):
        bench.inject(cell, word, bit_a, bit_b)
        bench.send(build(message, rng))
        await settle(bench, number + 1)
    await run_bench(bench, 400)
    kinds = [(record.frame, record.kind) for record in bench.injections]
    assert kinds == [(number, kind) for number, (_, _, kind) in enumerate(cases)], kinds


async def drain(bench, limit=5000):
    """Wait until every frame sent so far is done and its cells are back."""
    for _ in range(limit):
        if bench.idle():
            return
        await ClockCycles(bench.dut.clk_i, 1)
    raise AssertionError(f"parser not idle after {limit} cycles")


@cocotb.test()
async def test_fragment_short_after_reset(dut):
    """Fragment 0 of 1 to 30 sample bytes as the first frame after a reset.

    Its only cell is partly filled while the cell register has never been
    loaded, so every word and check bit must still be known and match the
    model, which takes the bytes past the payload as zeros. The later fragment
    of the rest of the message follows on the same cell register.
    """
    rng = random.Random(52)
    bench = Bench(dut, seed=52, reassembly=True, write_ready=Ready(rng),
                  desc_ready=Ready(rng), drop_ready=Ready(rng))
    await bench.start()
    sent = 0
    for packing in (0, 1):
        pc_id = PC_ID_OF_PACKING[packing]
        for vlan in (False, True):
            for size in range(1, 31):
                message = first_fragment(rng, pc_id, packing, 240, size, vlan=vlan)
                prediction = bench.send(build(message, rng))
                assert prediction.outcome == ACCEPTED, (size, prediction.reasons)
                rest = later_fragment(rng, pc_id, 36 - size, vlan=vlan, seq=message.seq)
                prediction = bench.send(build(rest, rng))
                assert prediction.outcome == ACCEPTED, (size, prediction.reasons)
                sent += 2
                await drain(bench)
                await bench.reset_midway()
    await run_bench(bench, 400)
    assert bench.descs == sent, (bench.descs, sent)


@cocotb.test()
async def test_descriptor_latency(dut):
    """Cycles from the last beat to the descriptor, for messages and fragments alike."""
    rng = random.Random(51)
    bench = Bench(dut, seed=51, reassembly=True, write_ready=Ready(rng), desc_ready=Ready(rng),
                  drop_ready=Ready(rng))
    await bench.start()
    for number in range(60):
        vlan = bool(number & 1)
        kind = number % 3
        if kind == 0:
            message = good(rng.choice((0, 1, 2)), vlan, rng)
        elif kind == 1:
            message = first_fragment(rng, 0x0101, 0, 300, rng.randint(1, 700), vlan=vlan)
        else:
            message = later_fragment(rng, 0x0101, rng.randint(1, 700), vlan=vlan)
        bench.send(build(message, rng))
    await run_bench(bench, 400)
    for kind, latencies in bench.desc_latency.items():
        dut._log.info(f"{kind}: last beat to descriptor valid in {min(latencies)} to "
                      f"{max(latencies)} cycles over {len(latencies)}")
        assert max(latencies) <= DESC_LATENCY_MAX, (kind, max(latencies))
    assert bench.desc_latency["message"] and bench.desc_latency["fragment"]
