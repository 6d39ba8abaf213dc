import random
import struct

import numpy as np
import pytest
from scipy.signal import upfirdn

import ecpri
from bby_model import BbyModel
from ecpri import IqMessage, pack_samples, parse_frame, unpack_samples
from playout import (CLASS_DISABLED, CLASS_DUPLICATE, CLASS_EARLY, CLASS_LATE, CLASS_MISPLACED,
                     CLASS_ON_TIME, CLASS_OUTSIDE, GATE_GUARD, StreamConfig)
from resampler import (align, branch_delay, output_offset, prefix_delay, round_half_even_shift,
                       upfirdn_exact, upfirdn_int64)
from timebase import TimeBase, frame_distance

DST = bytes.fromhex("020000000001")
SRC = bytes.fromhex("020000000002")


def ether(payload, vlan=None, ethertype=0xAEFE):
    head = DST + SRC
    if vlan is not None:
        head += struct.pack(">HH", 0x8100, vlan)
    frame = head + struct.pack(">H", ethertype) + payload
    return frame + bytes(max(0, 60 - len(frame)))


def table(*entries):
    rows = [(False, 0, 0)] * 16
    for k, row in entries:
        rows[k] = row
    return rows


# Resampler

@pytest.mark.parametrize("L,M", [(1, 1), (3, 2), (2, 3), (3, 5), (4, 3), (5, 4), (8, 7), (1, 8), (7, 8)])
def test_upfirdn_matches_scipy(L, M):
    rng = np.random.default_rng(L * 10 + M)
    taps = rng.integers(-(1 << 17), 1 << 17, rng.integers(1, 49))
    x = rng.integers(-32768, 32768, 300)
    padded = np.concatenate([np.zeros(prefix_delay(L, M), dtype=np.int64), taps])
    reference = upfirdn(padded.astype(np.float64), x.astype(np.float64), L, M)
    n = len(reference)
    exact = upfirdn_exact(taps, x, L, M, n)
    assert exact == [int(v) for v in reference]
    assert list(upfirdn_int64(taps, x, L, M, n)) == exact


def test_branch_delay_values():
    assert [branch_delay(L, M) for L, M in [(3, 5), (3, 2), (2, 3), (1, 7), (8, 1), (5, 4)]] == [3, 1, 1, 0, 0, 3]


def test_paper_three_fifths_by_impulse():
    # 15 taps, L = 3, M = 5: one coefficient per path at a time, unit input impulse at sample 0
    L, M, taps = 3, 5, 15
    assert branch_delay(L, M) == 3
    q = [(j * M) // L for j in range(3)]
    r = [(j * M) % L for j in range(3)]
    assert q == [0, 1, 3]
    assert r == [0, 2, 1]
    for t in range(taps):
        h = [0] * taps
        h[t] = 1000 + t
        x = [0] * 12
        x[0] = 1
        y = upfirdn_exact(h, x, L, M, 20)
        hits = [j for j, v in enumerate(y) if v]
        # tap t sits in path t mod 3; output j uses path jM mod L on input q - 3 - t // 3
        expected = [j for j in range(20) if (j * M) % L == t % L and (j * M) // L - 3 - t // L == 0]
        assert hits == expected
        assert all(y[j] == 1000 + t for j in hits)
    # extra delay of three input samples: path 0 gives y[3m] = x[5m - 3]
    y = upfirdn_exact([1] + [0] * 14, [0, 0, 7, 0, 0, 0, 0, 9], L, M, 12)
    assert y[0] == 0 and y[3] == 7 and y[6] == 9
    assert [j for j, v in enumerate(y) if v] == [3, 6]


def test_round_half_even():
    s = 34
    unit = 1 << s
    cases = {unit // 2: 0, 3 * unit // 2: 2, 5 * unit // 2: 2, -unit // 2: 0, -3 * unit // 2: -2,
             unit // 2 + 1: 1, unit // 2 - 1: 0, -unit // 2 - 1: -1, 7 * unit: 7}
    for value, expected in cases.items():
        assert round_half_even_shift(value, s) == expected


def test_align_saturates_and_rounds_once():
    assert align(1 << 17, 0x20000) == (1, False)
    assert align(32767 << 17, 0x20000) == (32767, False)
    assert align(32768 << 17, 0x20000) == (32767, True)
    assert align(-(32769 << 17), 0x20000) == (-32768, True)
    # 0.5 + 2**-18: one rounding of the full product goes up, rounding in two steps would not
    assert align((1 << 16) + 1, 0x20000) == (1, False)
    assert align(1 << 16, 0x20000) == (0, False)
    assert align(3 << 16, 0x20000) == (2, False)


def test_aligned_output_within_one_lsb_of_float():
    rng = np.random.default_rng(5)
    for _ in range(2000):
        y = int(rng.integers(-(1 << 40), 1 << 40))
        gain = int(rng.integers(0, 1 << 18))
        value, saturated = align(y, gain)
        reference = np.clip(float(y) * float(gain) / 2.0 ** 34, -32768, 32767)
        assert abs(value - reference) <= 1.0
        assert saturated == (not -32768.5 <= y * gain / 2 ** 34 <= 32767.5) or abs(value) >= 32767


def test_output_cadence():
    assert [output_offset(k, 3, 2, 4) for k in range(6)] == [0, 3, 6, 8, 11, 14]
    assert [output_offset(k, 1, 1, 16) for k in range(3)] == [0, 16, 32]
    assert [output_offset(k, 4, 1, 4) for k in range(5)] == [0, 1, 2, 3, 4]


# Packing

def test_pack_16bit_layout():
    assert pack_samples(0, [(1, -2), (-32768, 32767)]) == bytes.fromhex("0001fffe80007fff")


def test_pack_bfp9_layout():
    mantissas = [(1, 0)] + [(0, 0)] * 10 + [(0, -1)]
    data = pack_samples(1, mantissas, [5])
    assert len(data) == 28
    assert data[0] == 5
    # I0 = 000000001 then Q0 ..., the last Q is 111111111
    assert data[1:3] == bytes([0x00, 0x80])
    assert int.from_bytes(data[1:], "big") & 0x1FF == 0x1FF
    samples, shift = unpack_samples(1, data, 12)
    assert shift == 5
    assert samples[0] == (32, 0) and samples[11] == (0, -32)


def test_pack_bfp12_layout():
    mantissas = [(0x7FF, -0x800)] + [(0, 0)] * 11
    data = pack_samples(2, mantissas, [0xF4])
    assert len(data) == 37
    assert data[:4] == bytes([0xF4, 0x7F, 0xF8, 0x00])
    samples, shift = unpack_samples(2, data, 12)
    assert shift == 4
    assert samples[0] == (0x7FF << 4, -0x800 << 4)


@pytest.mark.parametrize("packing,limit", [(1, 7), (2, 4)])
def test_bfp_round_trip(packing, limit):
    width = ecpri.MANTISSA_BITS[packing]
    rng = random.Random(packing)
    mantissas = [(rng.randrange(-(1 << width - 1), 1 << width - 1), rng.randrange(-(1 << width - 1), 1 << width - 1))
                 for _ in range(48)]
    shifts = [rng.randrange(0, limit + 1) for _ in range(4)]
    samples, worst = unpack_samples(packing, pack_samples(packing, mantissas, shifts), 48)
    assert worst == max(shifts)
    assert samples == [(i << shifts[k // 12], q << shifts[k // 12]) for k, (i, q) in enumerate(mantissas)]
    assert all(-32768 <= v <= 32767 for pair in samples for v in pair)


# Parser outcomes

def message(**fields):
    defaults = dict(pc_id=0x1234, seq=7, frame=3, index=0, count=12, packing=0,
                    samples=[(k, -k) for k in range(12)])
    defaults.update(fields)
    return IqMessage(**defaults)


TABLE = table((3, (True, 0x1234, 5)), (1, (False, 0x1234, 2)), (7, (True, 0x1234, 6)))
PACKING = {5: 0, 6: 1}


def outcome(frame, bad_fcs=False, eaxc=TABLE):
    return parse_frame(frame, bad_fcs, eaxc, PACKING).outcome


def test_accepted_uses_lowest_valid_entry():
    result = parse_frame(ether(message().ecpri_bytes()), False, TABLE, PACKING)
    assert result.outcome == 0 and result.stream == 5
    assert result.samples == [(k, -k) for k in range(12)]


def test_vlan_tagged_frame():
    assert outcome(ether(message().ecpri_bytes(), vlan=0x0123)) == 0
    assert outcome(ether(message().ecpri_bytes(), vlan=0x0123, ethertype=0x0800)) == 6


def test_outcome_precedence():
    good = ether(message().ecpri_bytes())
    assert outcome(ether(message().ecpri_bytes(), ethertype=0x0800), bad_fcs=True) == 1
    assert outcome(good[:13]) == 6
    assert outcome(ether(message(revision=2).ecpri_bytes(), ethertype=0x88F7)) == 6
    assert outcome(ether(message(revision=2, e_bit=0).ecpri_bytes())) == 2
    assert outcome(ether(message(e_bit=0, pc_id=0x999).ecpri_bytes())) == 4
    assert outcome(ether(message(subseq=1).ecpri_bytes())) == 4
    assert outcome(ether(message(pc_id=0x999).ecpri_bytes())) == 3
    assert outcome(good) == 0


@pytest.mark.parametrize("fields", [
    dict(revision=2), dict(c_bit=1), dict(msg_type=2), dict(size=20 + 47), dict(count=0, samples=[]),
    dict(index=0x01000000), dict(packing=3, layout=0), dict(packing=1), dict(e_bit=0, packing=1),
])
def test_malformed_headers(fields):
    assert outcome(ether(message(**fields).ecpri_bytes())) == 2


def test_reserved_bits_ignored():
    assert outcome(ether(message(reserved_bits=7).ecpri_bytes())) == 0


def test_lengths_and_padding():
    short = message(count=1, samples=[(5, 5)])
    frame = ether(short.ecpri_bytes())
    assert len(frame) == 60 and outcome(frame) == 0
    body = message().ecpri_bytes()
    assert outcome(ether(body + bytes(4))) == 2
    assert outcome(ether(body)[:-1]) == 2
    assert outcome(ether(body[:20])) == 2
    fits = message(count=369, samples=[(1, 1)] * 369)
    assert len(fits.ecpri_bytes()) == 1500 and outcome(ether(fits.ecpri_bytes())) == 0
    big = message(count=370, samples=[(1, 1)] * 370)
    assert outcome(ether(big.ecpri_bytes())) == 2


def test_bfp_rules():
    good = message(pc_id=0x55, packing=1, count=24, samples=[(1, 1)] * 24, shifts=[7, 0])
    eaxc = table((0, (True, 0x55, 6)))
    assert outcome(ether(good.ecpri_bytes()), eaxc=eaxc) == 0
    too_far = message(pc_id=0x55, packing=1, count=24, samples=[(1, 1)] * 24, shifts=[0, 8])
    assert outcome(ether(too_far.ecpri_bytes()), eaxc=eaxc) == 2
    high_nibble = message(pc_id=0x55, packing=1, count=24, samples=[(1, 1)] * 24, shifts=[0xF7, 0x30])
    assert outcome(ether(high_nibble.ecpri_bytes()), eaxc=eaxc) == 0
    odd = message(pc_id=0x55, packing=1, count=13, samples=[(1, 1)] * 24)
    assert outcome(ether(odd.ecpri_bytes()), eaxc=eaxc) == 2


# Arrival classes and the window

P = 26880
CFG = StreamConfig(rate=0, packing=0, L=1, M=1, early=49152, late=12288, ta=300, arm=2)


def build_model(cfg=CFG, pulses=6, enable=100):
    model = BbyModel(P)
    model.set_eaxc(0, 0, 0x100, 0)
    model.set_coefficients(0, [1 << 17])
    model.enable(0, cfg, enable)
    for k in range(pulses):
        model.pulse(1000 + k * P)
    return model


def air(frame, index, cfg=CFG):
    # frame 0 starts at cycle 1000
    return 1000 + frame * P + index * cfg.cps + cfg.ta


def send(model, seq, frame, index, count, lead=None, port=0, arrival=None):
    samples = [(seq * 100 + k, -k) for k in range(count)]
    data = ether(IqMessage(0x100, seq, frame, index, count, 0, samples).ecpri_bytes())
    arrival = air(frame, index) - lead if arrival is None else arrival
    model.add_frame(port, data, False, arrival)
    return arrival


def test_hand_worked_classes():
    # air(2, i) = 55060 + 4i, air(3, i) = 81940 + 4i; nothing is played out before 42900
    model = build_model(enable=30000)
    cases = [
        (1, 1, 0, 20000, CLASS_DISABLED),
        (2, 2, 6700, 31000, CLASS_MISPLACED),
        (3, 3, 0, 31100, CLASS_EARLY),
        (4, 3, 6700, 31200, CLASS_MISPLACED),
        (11, 3, 100, 32000, CLASS_EARLY),
        (10, 2, 3000, 40000, CLASS_ON_TIME),
        (10, 2, 3100, 40100, CLASS_DUPLICATE),
        (47, 2, 5000, 40200, CLASS_OUTSIDE),
        (46, 2, 4900, 40300, CLASS_ON_TIME),
        (239, 2, 1000, 40400, CLASS_ON_TIME),
        (238, 2, 900, 40500, CLASS_OUTSIDE),
        (5, 2, 100, 50000, CLASS_LATE),
    ]
    for seq, frame, index, arrival, _ in cases:
        send(model, seq, frame, index, 100, arrival=arrival)
    model.run(until=1000 + 5 * P)
    assert [(a, k) for a, k, _ in model.classes(0)] == [(c[3], c[4]) for c in cases]
    assert model.stream_counters(0, t=50000)[:7] == [3, 2, 1, 1, 2, 1, 2]
    assert not model.warnings


def test_window_edges_after_anchor():
    for offset, expected in [(-27, CLASS_ON_TIME), (-28, CLASS_OUTSIDE), (36, CLASS_ON_TIME), (37, CLASS_OUTSIDE)]:
        model = build_model()
        first = send(model, 100, 2, 3000, 10, 30000)
        send(model, 100 + offset, 2, 3000 + 20 * offset, 10, arrival=first + 1000)
        model.run(until=1000 + 3 * P)
        assert model.classes(0)[1][1] == expected, offset


def test_playout_lost_reordered_late_and_passed():
    model = build_model()
    lead = 30000
    # frame 2: messages of 240 samples at 0, 240, ...; seq 3 lost, seq 5 before seq 4, seq 7 late
    for seq in range(28):
        index = seq * 240
        if seq == 3:
            continue
        if seq == 4:
            send(model, 4, 2, index, 240, lead - 500)
            continue
        if seq == 5:
            send(model, 5, 2, index, 240, lead + 1200)
            continue
        if seq == 7:
            send(model, 7, 2, index, 240, 5000)
            continue
        send(model, seq, 2, index, 240, lead)
    # seq 28 overlaps seq 27 on frame 3 and is released; seq 29 starts inside it and is passed
    send(model, 28, 3, 0, 240, lead)
    send(model, 29, 3, 120, 240, lead)
    send(model, 30, 3, 360, 240, lead)
    model.run(until=1000 + 5 * P)
    classes = {seq: k for _, k, seq in model.classes(0)}
    assert classes[7] == CLASS_LATE
    assert all(classes[s] == CLASS_ON_TIME for s in classes if s != 7)
    released = [m.seq for _, m in model.streams[0].released]
    assert released == [s for s in range(31) if s not in (3, 7, 29)]
    assert [m.seq for _, m in model.streams[0].discarded] == [29]
    counters = model.stream_counters(0, t=air(3, 6719) - CFG.late + GATE_GUARD)
    assert counters[0] == 29 and counters[2] == 1 and counters[8] == 1
    # seq 3 and 7 of frame 2, then 240..359 and 600..6719 of frame 3
    assert counters[7] == 240 * 2 + 120 + 6120
    x_i, _ = model.streams[0].input_samples(3 * 6720)
    assert x_i[719] == 2 * 100 + 239
    assert x_i[720:960] == [0] * 240 and x_i[1680:1920] == [0] * 240
    assert x_i[960] == 400 and x_i[1200] == 500
    assert x_i[6720 + 120] == 2800 + 120
    assert x_i[6720 + 240:6720 + 360] == [0] * 120
    assert x_i[6720 + 360] == 3000


def test_decision_time_bounds():
    # 3/2 with K = 5: D = 3, so position X is first used by y[max(5, ceil((3X + 3) / 2))]
    cfg = StreamConfig(rate=0, packing=0, L=3, M=2, K=5, early=49152, late=12288, ta=300, arm=2)
    model = build_model(cfg)
    send(model, 1, 2, 100, 50, 30000)
    model.run(until=1000 + 5 * P)
    state = model.streams[0]
    first = 1000 + 2 * P + 300 + 64
    assert state.need(0) == first
    assert state.need(10) == first + 32
    # the first sample of the next frame is already needed by output 10,077 of this one
    assert state.need(P // 4) == first + 26872
    assert state.latest_decision(0) == first - 1
    # positions 0 to 2 all feed y[5] first
    assert state.last_needed(first - 1) == 2 and state.last_needed(first - 2) == -1
    # the message at 100 is decided at its gate, or at the latest just before y[152], output 147, is strobed
    released = {m.seq: when for when, m in state.released}
    assert released[1] == air(2, 100, cfg) - cfg.late + GATE_GUARD
    late_released = {m.seq: when for when, m in model.lagging_streams[0].released}
    assert late_released[1] == first + 392 - 1
    # one cycle before output 30 is strobed, positions 0 to 22 must be zero-filled, while every zero position up to
    # 3,075 may already be
    assert model.stream_counters(0, t=first + 79, latest=True)[7] == 23
    assert model.stream_counters(0, t=first + 79)[7] == 100 + 3075 - 149
    low, high = model.stream_counter_bounds(0, first + 79)
    assert (low[7], high[7]) == (23, 100 + 3075 - 149) and low[:7] == high[:7] == [1, 0, 0, 0, 0, 0, 0]


def test_unanchor_and_reanchor():
    model = build_model()
    send(model, 10, 2, 0, 100, 30000)
    # seq 10 is released at gate(0) = 42900, which empties the window
    send(model, 200, 2, 2000, 100, arrival=45000)
    send(model, 201, 2, 2100, 100, arrival=45100)
    send(model, 100, 2, 2200, 100, arrival=45200)
    model.run(until=1000 + 4 * P)
    assert [k for _, k, _ in model.classes(0)] == [CLASS_ON_TIME] * 3 + [CLASS_OUTSIDE]
    assert [m.seq for _, m in model.streams[0].released] == [10, 200, 201]


def test_stop_discards_and_disables():
    model = build_model()
    send(model, 1, 2, 0, 100, 30000)
    send(model, 2, 2, 100, 100, 30000)
    model.stop(0, air(2, 0) - 20000)
    send(model, 3, 2, 200, 100, 19000)
    model.run(until=1000 + 4 * P)
    assert [k for _, k, _ in model.classes(0)] == [CLASS_ON_TIME, CLASS_ON_TIME, CLASS_DISABLED]
    assert model.stream_counters(0)[8] == 2


# Radio side

def test_impulse_through_model_with_delay_drop():
    cfg = StreamConfig(rate=0, packing=0, L=3, M=2, K=5, early=49152, late=12288, ta=300, arm=2)
    model = build_model(cfg)
    taps = [0] * 48
    taps[0], taps[4] = 1 << 17, -(1 << 16)
    model.set_coefficients(0, taps)
    samples = [(0, 0)] * 12
    samples[3] = (1000, -999)
    data = ether(IqMessage(0x100, 1, 2, 60, 12, 0, samples).ecpri_bytes())
    model.add_frame(0, data, False, air(2, 60) - 30000)
    model.run(until=1000 + 5 * P)
    out = model.outputs(0, 2)
    n_out = 6720 * 3 // 2
    assert len(out) == 2 * n_out
    assert out[0].cycle == 1000 + 2 * P + 300 + 64
    assert out[n_out].cycle == 1000 + 3 * P + 300 + 64
    assert out[1].cycle - out[0].cycle == 3 and out[2].cycle - out[0].cycle == 6
    # input 63 meets tap 0 at output 3 x 63 / 2, tap 4 sits on path 1, one input later
    # p = 1: tap 0 meets input 63 at 2j = 3 x 64, tap 4 (path 1) at 2j = 3 x 65 + 1; -999 / 2 ties to even
    nonzero = {k: (s.i, s.q) for k, s in enumerate(out) if s.i or s.q}
    assert nonzero == {96 - 5: (1000, -999), 98 - 5: (-500, 500)}
    assert model.stream_counters(0, t=air(3, 6719) - cfg.late + GATE_GUARD)[7] == 2 * 6720 - 12


def test_early_and_late_pulse_strobes():
    # frame 3 ends a quarter frame early, frame 5 starts 300 cycles late
    cfg = StreamConfig(rate=0, packing=0, L=1, M=1, early=49152, late=12288, ta=300, arm=2)
    model = BbyModel(P)
    model.set_coefficients(0, [1 << 17])
    model.enable(0, cfg, 100)
    pulses = [1000, 1000 + P, 1000 + 2 * P, 1000 + 3 * P]
    pulses += [pulses[-1] + P - P // 4]
    pulses += [pulses[-1] + P + 300, pulses[-1] + 2 * P + 300]
    for cycle in pulses:
        model.pulse(cycle)
    model.run(until=pulses[-1] + P)
    out = model.outputs(0, 5)
    n_out = P // 4
    start = [p + 300 + 64 for p in pulses]
    frames = {}
    for strobe in out:
        rel = max(k for k in range(2, 7) if start[k] <= strobe.cycle) - 2
        frames.setdefault(rel, []).append(strobe)
    # frame 3 is cut at frame 4's first strobe, every other frame is whole
    assert [len(frames[r]) for r in range(5)] == [n_out, n_out - P // 16, n_out, n_out, n_out]
    assert frames[1][-1].cycle == start[4] - 4
    # last-guard zeros may replace samples from the early pulse until frame 5's first strobe
    allowed = [s.cycle for s in out if s.guard_allowed]
    assert min(allowed) >= pulses[4] and max(allowed) < start[5]
    assert all(s.guard_allowed for s in frames[2])
    assert not any(s.guard_allowed for r in (0, 3, 4) for s in frames[r])
    assert model.align_errors(0) == [pulses[4], pulses[5]]
    assert model.align_errors(0, t=pulses[5] - 1) == [pulses[4]]


def test_cut_outputs_and_exact_reach():
    from bby_model import cut_outputs, exact_reach
    cfg = StreamConfig(rate=0, packing=0, L=3, M=2)
    # strobe k of a 3/2 frame at 122.88 Msps lies ceil(8k / 3) cycles after the first, 10,080 in a frame
    assert cut_outputs(cfg, P, P) == 0
    assert cut_outputs(cfg, P, P - 1) == 0
    assert cut_outputs(cfg, P, P - 2) == 1
    assert cut_outputs(cfg, P, P - 16) == 6
    assert cut_outputs(cfg, P, P - 24) == 9
    assert cut_outputs(cfg, P, P - 39) == 14
    assert cut_outputs(cfg, P, P - 40) == 15
    # B = 32 - 2L - ceil(32L / (M cps))
    assert exact_reach(cfg) == 32 - 6 - 12
    assert exact_reach(StreamConfig(rate=0, L=4, M=1)) == 32 - 8 - 32
    assert exact_reach(StreamConfig(rate=0, L=1, M=1)) == 32 - 2 - 8
    assert exact_reach(StreamConfig(rate=2, L=2, M=1)) == 32 - 4 - 4


def early_pulse_model(cfg, early_by, streams=1):
    """Frames 2 to 5 of a stream, with the pulse of frame 4 early_by cycles early. Other streams share the
    configuration and only load the engine."""
    model = BbyModel(P)
    model.set_coefficients(0, [1 << 17])
    for s in range(streams):
        model.enable(s, cfg, 100)
    pulses = [1000 + k * P for k in range(4)]
    pulses += [pulses[-1] + P - early_by, pulses[-1] + 2 * P - early_by]
    for cycle in pulses:
        model.pulse(cycle)
    model.run(until=pulses[-1] + P)
    return model, pulses


def test_early_pulse_exact_case():
    # four 3/2 streams load half the engine, and 16 cycles early cut 6 outputs, within B = 14
    cfg = StreamConfig(rate=0, packing=0, L=3, M=2, K=2, early=49152, late=12288, ta=300, arm=2)
    model, pulses = early_pulse_model(cfg, 16, streams=4)
    regular, _ = early_pulse_model(cfg, 0)
    out = model.outputs(0, 4)
    same = regular.outputs(0, 4)
    n_out = P // 4 * 3 // 2
    assert not any(s.guard_allowed for s in out)
    assert len(out) == 4 * n_out - 6
    [early] = model.early_pulses[0]
    assert (early.pulse, early.cut, early.exact) == (pulses[4], 6, True)
    # the cut frame keeps its first n_out - 6 strobes, the new frame is the same outputs 16 cycles sooner
    assert [(s.cycle, s.i, s.q) for s in out[:2 * n_out - 6]] == [(s.cycle, s.i, s.q) for s in same[:2 * n_out - 6]]
    assert [(s.cycle + 16, s.i, s.q) for s in out[2 * n_out - 6:]] == [(s.cycle, s.i, s.q) for s in same[2 * n_out:]]
    assert out[2 * n_out - 6].cycle == pulses[4] + 300 + 64
    assert model.guard_most(0, out) == 0
    assert model.align_errors(0) == [pulses[4]]


def test_early_pulse_full_engine_bound():
    # eight 3/2 streams fill the engine, 24 cycles early cut 9 outputs
    cfg = StreamConfig(rate=0, packing=0, L=3, M=2, early=49152, late=12288, ta=300, arm=2)
    model, pulses = early_pulse_model(cfg, 24, streams=8)
    out = model.outputs(0, 4)
    [early] = model.early_pulses[0]
    assert (early.cut, early.exact) == (9, False)
    first = pulses[4] + 300 + 64
    # zeros may fall on strobes from S0 to S0 + 2 x 3 x ceil(9 / 3) + 160, 67 of them at ceil(8k / 3), and
    # one strobe more for the refill
    allowed = [s.cycle - first for s in out if s.guard_allowed]
    assert allowed == [-(-8 * k // 3) for k in range(68)]
    assert model.guard_most(0, out) == 68
    assert model.guard_most(0, out, last=first + 178) == 67


def test_early_pulse_past_exact_reach():
    # one 3/2 stream, 40 cycles early cut 15 outputs, one more than B
    cfg = StreamConfig(rate=0, packing=0, L=3, M=2, early=49152, late=12288, ta=300, arm=2)
    model, pulses = early_pulse_model(cfg, 40)
    out = model.outputs(0, 4)
    [early] = model.early_pulses[0]
    assert (early.cut, early.exact) == (15, False)
    # S0 + 2 x 3 x 5 + 160 holds strobes 0 to 71, and the refill adds one
    assert model.guard_most(0, out) == 73


def test_pulse_one_cycle_early():
    # the frame still has all its strobes before the next one starts, so the pulse is not early
    cfg = StreamConfig(rate=0, packing=0, L=3, M=2, early=49152, late=12288, ta=300, arm=2)
    model, pulses = early_pulse_model(cfg, 1)
    out = model.outputs(0, 4)
    assert len(out) == 4 * (P // 4 * 3 // 2)
    assert model.early_pulses[0] == [] and model.align_errors(0) == []
    assert not any(s.guard_allowed for s in out)


def test_underrun_span():
    cfg = StreamConfig(rate=0, packing=0, L=1, M=1, early=49152, late=12288, ta=300, arm=2)
    model = BbyModel(P)
    model.set_coefficients(0, [1 << 17])
    model.enable(0, cfg, 100)
    for k in range(5):
        model.pulse(1000 + k * P)
    start = 1000 + 3 * P + 300 + 64 + 4000
    # 90 cycles dry: E = b + ceil(90 x 2 / (3 - 1)) + 160 = start + 340, strobes every 4 cycles from start
    model.underrun(0, start, start + 90)
    model.run(until=1000 + 5 * P)
    out = model.outputs(0, 2)
    allowed = [s.cycle - start for s in out if s.guard_allowed]
    assert allowed == list(range(0, 341, 4)) + [344]
    assert model.guard_most(0, out) == 87


def test_underrun_takes_early_pulse_out_of_exact_case():
    cfg = StreamConfig(rate=0, packing=0, L=3, M=2, early=49152, late=12288, ta=300, arm=2)
    model = BbyModel(P)
    model.set_coefficients(0, [1 << 17])
    model.enable(0, cfg, 100)
    pulses = [1000 + k * P for k in range(4)] + [1000 + 4 * P - 16, 1000 + 5 * P - 16]
    for cycle in pulses:
        model.pulse(cycle)
    model.underrun(0, pulses[3] + 5000, pulses[3] + 5100)
    model.run(until=pulses[-1] + P)
    model.outputs(0, 4)
    [early] = model.early_pulses[0]
    assert (early.cut, early.exact) == (6, False)
    assert [span.cause for span in model.guard_spans[0]] == ["underrun", "early pulse"]


def test_block_load():
    from fractions import Fraction
    from resampler import block_load
    assert block_load([(0, 1)] * 4) == 1
    assert block_load([(0, 1)] * 3 + [(0, 3)] * 3) == 1
    assert block_load([(0, 1)] * 3 + [(0, 3)] * 3 + [(2, 8)]) == 1 + Fraction(1, 128)
    assert block_load([(0, 2)] * 8) == 1


def test_timebase_prediction_and_load():
    tb = TimeBase(1000)
    assert tb.pulse(50) == 0
    assert tb.pulse(1050) == 1
    tb.load(0xFFFE)
    assert tb.pulse(2050) == 0xFFFE
    assert tb.pulse(3050) == 0xFFFF
    assert tb.epoch(2, 3100) == 3050 + 3 * 1000
    assert tb.epoch(0xFFFD, 3100) == 1050
    assert frame_distance(1, 0xFFFF) == 2 and frame_distance(0xFFFF, 1) == -2


def test_model_outputs_against_float_reference():
    cfg = StreamConfig(rate=1, packing=2, L=4, M=3, coef_set=2, K=3, early=49152, late=12288, ta=40, arm=2,
                       gain=0x1C000)
    model = build_model(cfg)
    model.set_eaxc(0, 0, 0x100, 0)
    from resampler import design_taps
    taps = design_taps(4, 3, 40)
    model.set_coefficients(2, taps)
    rng = random.Random(9)
    samples = []
    n_in = P // 8
    for seq, index in enumerate(range(0, n_in, 240)):
        mantissas = [(rng.randrange(-2048, 2048), rng.randrange(-2048, 2048)) for _ in range(240)]
        shifts = [rng.randrange(0, 5) for _ in range(20)]
        data = ether(IqMessage(0x100, seq, 2, index, 240, 2, mantissas, shifts).ecpri_bytes())
        model.add_frame(1 if seq % 2 else 0, data, False, 1000 + 2 * P + index * 8 - 30000)
        samples += [(i << shifts[k // 12], q << shifts[k // 12]) for k, (i, q) in enumerate(mantissas)]
    model.set_eaxc(1, 5, 0x100, 0)
    model.run(until=1000 + 5 * P)
    out = model.outputs(0, 1)
    padded = np.concatenate([np.zeros(prefix_delay(4, 3)), np.asarray(taps, dtype=np.float64) / 2 ** 17])
    for part, column in ((0, "i"), (1, "q")):
        x = np.array([s[part] for s in samples], dtype=np.float64)
        reference = upfirdn(padded, x, 4, 3)[cfg.K:cfg.K + len(out)] * cfg.gain / 2 ** 17
        reference = np.clip(reference, -32768, 32767)
        got = np.array([getattr(s, column) for s in out], dtype=np.float64)
        assert np.max(np.abs(got - reference)) <= 1.0
    assert sum(1 for s in out if s.i or s.q) > 0.9 * len(out)


def test_vector_align_matches_scalar():
    from bby_model import align_vector
    rng = np.random.default_rng(3)
    y = list(rng.integers(-(1 << 43), 1 << 43, 3000)) + [1 << 16, 3 << 16, -(1 << 16), -(3 << 16), (1 << 16) + 1]
    for gain in (0x20000, 0x1FFFF, 0x3FFFF, 0x10001, 0):
        values, saturated = align_vector(y, gain)
        for k, value in enumerate(y):
            assert (int(values[k]), bool(saturated[k])) == align(int(value), gain)


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_random_playout_invariants(seed):
    rng = random.Random(seed)
    model = build_model(pulses=7)
    sent = 0
    for seq in range(3 * 28):
        frame, index = 2 + seq // 28, (seq % 28) * 240
        if rng.random() < 0.1:
            continue
        send(model, seq & 0xFF, frame, index, 240, rng.randint(5000, 60000))
        sent += 1
        if rng.random() < 0.1:
            send(model, seq & 0xFF, frame, index, 240, rng.randint(13000, 48000))
            sent += 1
    until = 1000 + 6 * P
    model.run(until=until)
    state = model.streams[0]
    counts = model.stream_counters(0, until)
    assert sum(counts[:7]) == sent
    stored_now = len(state.slots)
    assert counts[0] == len(state.released) + len(state.discarded) + stored_now
    # positions are filled once each, by data or by zeros, in order up to the cursor
    filled = [0] * state.cursor
    for _, message in state.released:
        for p in range(message.position, message.position + message.count):
            filled[p] += 1
    for start, count in state.zero_runs:
        for p in range(start, start + count):
            filled[p] += 1
    assert set(filled) == {1}
    assert counts[7] == sum(count for _, count in state.zero_runs)
    for _, message in state.released:
        assert message.position >= 0


# Payload protection

import ecc  # noqa: E402
from ecpri import PACK_BFP9, PACK_BFP12, PACK_16  # noqa: E402


def test_code_columns():
    columns = ecc.COLUMNS
    assert len(columns) == 128 and len(set(columns)) == 128
    assert all(bin(c).count("1") in (3, 5) for c in columns)
    assert not set(columns) & set(ecc.UNIT_COLUMNS)
    assert columns[0] == 0x007 and columns[84] == 0x01F and columns[127] == 0x097


def test_check_bits_by_rows():
    # check bit r is the parity of the data bits whose column holds bit r
    rows = [sum(1 << i for i, c in enumerate(ecc.COLUMNS) if c >> r & 1) for r in range(9)]
    rng = random.Random(5)
    for _ in range(200):
        data = rng.getrandbits(128)
        expected = sum((bin(data & rows[r]).count("1") & 1) << r for r in range(9))
        code = ecc.encode(data)
        assert code >> 128 == expected and code & ((1 << 128) - 1) == data
        assert ecc.decode(code) == (data, ecc.NO_ERROR, 0)
    assert ecc.encode(1) == 0x007 << 128 | 1
    assert ecc.encode(1 << 127 | 1 << 84) == (0x097 ^ 0x01F) << 128 | 1 << 127 | 1 << 84


def test_every_single_flip_is_corrected():
    data = random.Random(6).getrandbits(128)
    code = ecc.encode(data)
    for bit in range(137):
        fixed, outcome, found = ecc.decode(code ^ 1 << bit)
        assert outcome == ecc.CORRECTED and fixed == data
        assert found == (ecc.COLUMNS[bit] if bit < 128 else 1 << (bit - 128))


def test_every_double_flip_is_uncorrectable():
    code = ecc.encode(random.Random(7).getrandbits(128))
    for a in range(137):
        for b in range(a + 1, 137):
            data, outcome, found = ecc.decode(code ^ 1 << a ^ 1 << b)
            assert outcome == ecc.UNCORRECTABLE, (a, b)
            assert found == ecc.syndrome(ecc.encode(0) ^ 1 << a ^ 1 << b)


def test_word_byte_order():
    cell = bytes(range(64))
    assert ecc.word_data(cell, 0) & 0xFF == 0x00
    assert ecc.word_data(cell, 1) >> 8 & 0xFF == 17
    assert ecc.word_data(cell, 3) >> 120 == 63
    # data bit 8 x 2 + 1 of word 1 is bit 1 of cell byte 18
    assert ecc.word_data(bytes(18) + b"\x02" + bytes(45), 1) == 1 << 17


def ecc_message(packing, count, seed=1):
    rng = random.Random(seed)
    if packing == PACK_16:
        samples = [(rng.randint(-30000, 30000), rng.randint(-30000, 30000)) for _ in range(count)]
        return samples, ecpri.pack_samples(packing, samples), samples
    width = ecpri.MANTISSA_BITS[packing]
    top = 1 << (width - 1)
    mantissas = [(rng.randrange(-top, top), rng.randrange(-top, top)) for _ in range(count)]
    shifts = [rng.randint(0, 16 - width) for _ in range(count // 12)]
    body = ecpri.pack_samples(packing, mantissas, shifts)
    return mantissas, body, unpack_samples(packing, body, count)[0]


def zeroed_at(read, expected):
    return [k for k, pair in enumerate(read.samples) if pair == (0, 0) and expected[k] != (0, 0)]


def test_read_16bit_poisons_four_samples():
    _, body, expected = ecc_message(PACK_16, 40)
    read = ecc.read_message(PACK_16, 40, body, ecc.Injection(0, 0, 1, 2, 5, 77))
    assert read.uncorrectable == 1 and read.corrected == 0 and read.zeroed == 4
    assert [k for k in range(40) if read.samples[k] != expected[k]] == [24, 25, 26, 27]
    assert read.events[0].cell == 1 and read.events[0].word == 2
    assert read.events[0].syndrome == ecc.COLUMNS[5] ^ ecc.COLUMNS[77]


@pytest.mark.parametrize("bit", [0, 63, 127, 128, 136])
def test_read_single_flip_changes_nothing(bit):
    for packing, count in ((PACK_16, 30), (PACK_BFP9, 36), (PACK_BFP12, 24)):
        _, body, expected = ecc_message(packing, count, seed=bit)
        read = ecc.read_message(packing, count, body, ecc.Injection(0, 0, 0, 3, bit))
        assert read.samples == expected and read.corrected == 1 and read.uncorrectable == 0 and read.zeroed == 0


def test_read_bfp9_group_across_cells():
    # groups of 28 bytes at 0, 28 and 56; group 2 straddles cells 0 and 1
    _, body, expected = ecc_message(PACK_BFP9, 36, seed=3)
    # word 3 of cell 0 (bytes 48 to 63): pairs 8 to 11 of group 1 and the shift byte of group 2
    read = ecc.read_message(PACK_BFP9, 36, body, ecc.Injection(0, 0, 0, 3, 128, 129))
    assert read.zeroed == 16
    assert [k for k in range(36) if read.samples[k] == (0, 0)] == list(range(20, 36))
    assert read.samples[:20] == expected[:20]
    assert read.events[0].syndrome == 0x003
    # word 0 of cell 1 (bytes 64 to 79): pairs 3 to 10 of group 2, whose shift byte is intact
    read = ecc.read_message(PACK_BFP9, 36, body, ecc.Injection(0, 0, 1, 0, 0, 1))
    assert read.zeroed == 8
    assert [k for k in range(36) if read.samples[k] != expected[k]] == list(range(27, 35))


def test_read_bfp12_group_across_cells():
    # groups of 37 bytes at 0 and 37; pair j of group 1 lies in bytes 38 + 3j to 40 + 3j
    _, body, expected = ecc_message(PACK_BFP12, 24, seed=4)
    read = ecc.read_message(PACK_BFP12, 24, body, ecc.Injection(0, 0, 0, 3, 10, 100))
    assert [k for k in range(24) if read.samples[k] != expected[k]] == list(range(15, 21))
    assert all(read.samples[k] == (0, 0) for k in range(15, 21)) and read.zeroed == 6
    # word 0 holds the shift byte of group 0
    read = ecc.read_message(PACK_BFP12, 24, body, ecc.Injection(0, 0, 0, 0, 130, 7))
    assert read.samples[:12] == [(0, 0)] * 12 and read.samples[12:] == expected[12:] and read.zeroed == 12


def test_read_poisoned_padding_zeroes_nothing():
    _, body, expected = ecc_message(PACK_16, 10)
    read = ecc.read_message(PACK_16, 10, body, ecc.Injection(0, 0, 0, 3, 1, 2))
    assert read.samples == expected and read.uncorrectable == 1 and read.zeroed == 0


@pytest.mark.parametrize("value,armed,refused", [
    (1 << 31 | 136, False, False), (1 << 31 | 137, False, True), (1 << 31 | 5, True, True),
    (1 << 31 | 23 << 19 | 5, False, False), (1 << 31 | 24 << 19 | 5, False, True),
    (1 << 31 | 1 << 16 | 136 << 8 | 5, False, False), (1 << 31 | 1 << 16 | 137 << 8 | 5, False, True),
    (1 << 31 | 1 << 16 | 5 << 8 | 5, False, True), (1 << 31 | 200 << 8 | 5, False, False),
    (24 << 19 | 200, True, False),
])
def test_inject_refusals(value, armed, refused):
    assert ecc.inject_refused(value, armed) == refused


def test_injection_register_layout():
    assert ecc.Injection(1, 0, 23, 3, 136, 135).register() == 0x81BF_8788
    assert ecc.Injection(0, 0, 2, 1, 7).register(arm=False) == 0x0012_0007


def ecc_model():
    model = build_model()
    model.set_eaxc(0, 1, 0x101, 1)
    model.enable(1, CFG, 100)
    return model


def test_model_counts_and_zeroes_played_messages():
    model = ecc_model()
    # seq 1 takes a double flip in cell 1 word 0, seq 2 a single flip, seq 3 is late and never read
    first = send(model, 1, 2, 0, 100, 30000)
    model.inject(0, first - 500, 1, 0, 3, 4)
    second = send(model, 2, 2, 100, 100, 30000)
    model.inject(0, first + 1, 0, 2, 128)
    model.inject(0, second + 1, 0, 0, 0, 1)
    send(model, 3, 2, 200, 100, CFG.late - 3000)
    model.run(until=1000 + 4 * P)
    assert [o for _, o in model.inject_outcomes] == ["injected"] * 3
    x_i, x_q = model.streams[0].input_samples(6720 * 3)
    position = 6720 * 0
    assert x_i[position + 16:position + 20] == [0] * 4 and x_q[position + 16:position + 20] == [0] * 4
    assert x_i[position + 15] == 115 and x_i[position + 20] == 120 and x_i[100:200] == [200 + k for k in range(100)]
    assert model.ecc_zeroed_bounds(0) == (4, 4) and model.ecc_zeroed_bounds(1) == (0, 0)
    assert model.ecc_count_bounds() == ((1, 1), (1, 1))
    assert model.ecc_irq() == (0xC0, 0xC0)
    assert model.ecc_log() == {1 << 31 | 0 << 9 | (ecc.COLUMNS[3] ^ ecc.COLUMNS[4])}
    # after a clear that follows the reads, the log stays empty
    assert model.ecc_log(since=air(2, 200)) == {0}
    # before the release nothing is counted
    assert model.ecc_count_bounds(t=air(2, 0) - CFG.late) == ((0, 0), (0, 0))


def test_model_injection_misses():
    model = ecc_model()
    first = send(model, 1, 2, 0, 100, 30000)
    model.add_frame(0, ether(b"\0" * 100, ethertype=0x0800), False, first + 200)
    model.inject(0, first + 100, 0, 0, 1, 2)
    model.inject(0, first + 300, 7, 0, 1, 2)
    send(model, 2, 2, 100, 100, arrival=first + 400)
    model.add_frame(0, ether(IqMessage(0x100, 9, 2, 300, 10, 0, [(1, 1)] * 10).ecpri_bytes(), ethertype=0x0800),
                    True, first + 600)
    model.inject(0, first + 500, 0, 0, 1, 2)
    model.run(until=1000 + 4 * P)
    assert [o for _, o in model.inject_outcomes] == ["missed", "missed", "injected or missed"]
    assert model.ecc_count_bounds() == ((0, 0), (0, 0)) and model.ecc_log() == {0}


def test_model_stop_gives_bounds():
    model = ecc_model()
    for seq in range(1, 6):
        arrival = send(model, seq, 2, 100 * (seq - 1), 100, 30000)
        model.inject(0, arrival - 50, 0, 1, 10, 20)
    # stop while seq 3 plays out; seq 4 and 5 are released too, and unpack may have read ahead into them
    model.stop(0, air(2, 250) + 64)
    model.run(until=1000 + 4 * P)
    assert model.ecc_zeroed_bounds(0) == (8, 20)
    assert model.ecc_count_bounds() == ((0, 0), (2, 5))
    assert model.ecc_irq() == (0x40, 0x40)
    word = 1 << 31 | 1 << 9 | (ecc.COLUMNS[10] ^ ecc.COLUMNS[20])
    assert model.ecc_log() == {word}


from bby_model import guard_zeros, strobes_within, underrun_debt_most  # noqa: E402


@pytest.mark.parametrize("L, M, rate", [(3, 2, 0), (4, 1, 0), (5, 4, 1), (1, 7, 2)])
def test_strobes_within_any_window(L, M, rate):
    cfg = StreamConfig(rate=rate, packing=0, L=L, M=M, early=49152, late=12288, ta=0, arm=2)
    cycles = [output_offset(k, L, M, cfg.cps) for k in range(200)]
    for width in range(0, 40):
        most = max(sum(1 for c in cycles if start <= c < start + width) for start in range(60))
        assert strobes_within(cfg, width) == most


def test_short_underrun_zeros():
    cfg = StreamConfig(rate=0, packing=0, L=3, M=2, early=49152, late=12288, ta=0, arm=2)
    # strobes at 0, 3, 6, 8, 11, ...: a refill one cycle later can miss one strobe, plus one for the crossing
    assert underrun_debt_most(cfg, 1) == 2
    assert underrun_debt_most(cfg, 3) == 3
    assert [guard_zeros(cfg, owed, False) for owed in range(4)] == [(0, 0), (1, 1), (2, 2), (3, 3)]
    # a full engine may skip a whole block for one owed sample
    assert [guard_zeros(cfg, owed, True) for owed in range(5)] == [(0, 0), (1, 3), (2, 3), (3, 3), (4, 6)]


def test_model_zeroed_tail_waits_for_next_run():
    # seq 1 ends at position 101, so its zeroed samples 100 and 101 (cell 6, word 1) share a FIFO word with seq 2
    model = ecc_model()
    first = send(model, 1, 2, 0, 102, 30000)
    model.inject(0, first - 500, 6, 1, 0, 1)
    send(model, 2, 2, 102, 98, arrival=first + 300)
    model.run(until=1000 + 4 * P)
    assert model.streams[0].released[0][1].ecc.zeroed_at == [100, 101]
    assert model.ecc_zeroed_bounds(0) == (2, 2)
    assert model.ecc_zeroed_bounds(0, t=air(2, 101) + 64) == (0, 2)
    stopped = ecc_model()
    first = send(stopped, 1, 2, 0, 102, 30000)
    stopped.inject(0, first - 500, 6, 1, 0, 1)
    stopped.stop(0, air(2, 102) + 64)
    stopped.run(until=1000 + 4 * P)
    assert stopped.ecc_zeroed_bounds(0) == (0, 2)


# Hitless switching

from fractions import Fraction  # noqa: E402

import switch  # noqa: E402
from playout import PendingConfig  # noqa: E402
from switch import arm_refusals, boundary_dropped, budget_ok, largest_rate, message_rate  # noqa: E402

SWITCH_P = 3360
CPS_OF = {0: 4, 1: 8, 2: 16}


def direct_sum(taps, x, L, M, flag, count, phase=0):
    """y2[m] = sum over taps t of h[t] x[flag + (m M - D - phase - t) / L], for the t where L divides
    m M - D - phase - t."""
    delay = ((L - 1) * M // L) * L + phase
    out = []
    for m in range(count):
        acc = 0
        for t, tap in enumerate(taps):
            step = m * M - delay - t
            if step % L == 0 and 0 <= flag + step // L < len(x):
                acc += tap * x[flag + step // L]
        out.append(acc)
    return out


def aligned(value, gain):
    return max(-32768, min(32767, round(Fraction(value * gain, 1 << 34))))


def switched_model(cfg, plan, frames, seed, taps, pulses=None):
    """A stream with switches plan = [(frame S, pending, arm time)], fed with random samples on every position
    of `frames` frames from the arm frame on. Returns the model and the input sequence, built here from the
    frame sizes rather than by the model."""
    rng = random.Random(seed)
    model = BbyModel(SWITCH_P)
    model.set_eaxc(0, 0, 0x100, 0)
    for coef_set, values in taps.items():
        model.set_coefficients(coef_set, values)
    model.enable(0, cfg, 100)
    for k in range(pulses or cfg.arm + frames + 3):
        model.pulse(1000 + k * SWITCH_P)
    for frame, pending, when in plan:
        model.arm_switch(0, frame, pending, when)
    x_i, x_q, seq = [], [], 0
    for frame in range(cfg.arm, cfg.arm + frames):
        rate = cfg.rate
        for first, pending, _ in plan:
            if frame >= first:
                rate = pending.rate
        cps = CPS_OF[rate]
        for index in range(0, SWITCH_P // cps, 120):
            count = min(120, SWITCH_P // cps - index)
            samples = [(rng.randint(-3000, 3000), rng.randint(-3000, 3000)) for _ in range(count)]
            x_i += [i for i, _ in samples]
            x_q += [q for _, q in samples]
            data = ether(IqMessage(0x100, seq & 0xFF, frame, index, count, 0, samples).ecpri_bytes())
            model.add_frame(0, data, False, 1000 + frame * SWITCH_P + index * cps + cfg.ta - 6000)
            seq += 1
    model.run(until=1000 + (cfg.arm + frames + 2) * SWITCH_P)
    return model, x_i, x_q


def expected_strobes(cfg, plan, taps, frames, x_i, x_q):
    """(cycle, I, Q) of every strobe from the cadence and the convolution sum, frame by frame."""
    configs = [cfg] + [pending.applied_to(cfg) for _, pending, _ in plan]
    firsts = [cfg.arm] + [frame for frame, _, _ in plan]
    frame_cfgs = [configs[max(k for k, first in enumerate(firsts) if frame >= first)]
                  for frame in range(cfg.arm, cfg.arm + frames)]
    n_in = [SWITCH_P // CPS_OF[c.rate] for c in frame_cfgs]
    n_out = [n * c.L // c.M for n, c in zip(n_in, frame_cfgs)]
    total = sum(n_out) + cfg.K
    z_i, z_q = [], []
    for k, c in enumerate(configs):
        flag = sum(n_in[:firsts[k] - cfg.arm])
        end = sum(n_out[:firsts[k + 1] - cfg.arm]) if k + 1 < len(configs) else total
        count = end - len(z_i)
        z_i += [aligned(v, c.gain) for v in direct_sum(taps[c.coef_set], x_i, c.L, c.M, flag, count, c.phase)]
        z_q += [aligned(v, c.gain) for v in direct_sum(taps[c.coef_set], x_q, c.L, c.M, flag, count, c.phase)]
    strobes = []
    for rel, c in enumerate(frame_cfgs):
        pulse = 1000 + (cfg.arm + rel) * SWITCH_P
        for k in range(n_out[rel]):
            j = sum(n_out[:rel]) + k + cfg.K
            strobes.append((pulse + cfg.ta + 64 + -(-k * c.M * c.cps // c.L), z_i[j], z_q[j]))
    return strobes, n_out


SWITCH_BASE = dict(packing=0, K=5, early=9000, late=4096, ta=300, arm=2)


@pytest.mark.parametrize("old,new", [
    ((0, 3, 2, 0), (1, 3, 1, 1)),
    ((2, 4, 1, 0), (0, 3, 2, 1)),
    ((0, 3, 2, 0), (2, 4, 1, 1)),
    ((0, 3, 2, 0), (0, 3, 2, 1)),
    ((2, 1, 1, 0), (0, 3, 8, 1)),
], ids=["three_halves_to_three_at_61", "four_at_30_to_three_halves", "three_halves_to_four_at_30",
        "coefficients_only", "flag_off_the_new_block_grid"])
def test_switch_outputs_match_convolution_sum(old, new):
    rng = random.Random(sum(old) * 10 + sum(new))
    taps = {0: [rng.randint(-6000, 6000) for _ in range(37)], 1: [rng.randint(-6000, 6000) for _ in range(44)]}
    rate, L, M, coef_set = old
    cfg = StreamConfig(rate=rate, L=L, M=M, coef_set=coef_set, **SWITCH_BASE)
    pending = PendingConfig(*new, gain=0x18000)
    # armed while frame 1 runs, before the receive window of frame 4 opens at 5,740
    plan = [(4, pending, 5000)]
    model, x_i, x_q = switched_model(cfg, plan, 4, seed=3, taps=taps)
    assert not model.warnings
    want, n_out = expected_strobes(cfg, plan, taps, 4, x_i, x_q)
    got = [(s.cycle, s.i, s.q) for s in model.outputs(0, 4)]
    assert len(got) == len(want) == sum(n_out)
    assert got == want
    assert sum(1 for _, i, q in got if i or q) > 0.9 * len(got)
    assert model.frame_outputs(0, 4) == n_out
    assert model.switch_taken(0) == [1000 + 4 * SWITCH_P + 300 + 64]


def test_switch_flag_position_off_the_new_block_grid():
    # two frames of 210 inputs at 30.72 Msps put the flag on input 420, which is 4 past a block of 8
    cfg = StreamConfig(rate=2, L=1, M=1, **SWITCH_BASE)
    pending = PendingConfig(0, 3, 8, 1, 0x20000)
    rng = random.Random(4)
    taps = [rng.randint(-6000, 6000) for _ in range(40)]
    x = [rng.randint(-3000, 3000) for _ in range(1000)]
    from resampler import outputs_from_flag
    assert 420 % 8 == 4
    assert list(outputs_from_flag(taps, x, 3, 8, 420, 150)) == direct_sum(taps, x, 3, 8, 420, 150)
    # the padded form of the specification, computed from the start with scipy
    padded = [0] * 4 + x
    u = upfirdn(np.concatenate([np.zeros(((3 - 1) * 8 // 3) * 3), np.asarray(taps, dtype=np.float64)]),
                np.asarray(padded, dtype=np.float64), 3, 8)
    assert [int(v) for v in u[3 * 424 // 8:3 * 424 // 8 + 150]] == direct_sum(taps, x, 3, 8, 420, 150)
    assert pending.applied_to(cfg).n_out(SWITCH_P) == 315


def test_chained_switches():
    rng = random.Random(8)
    taps = {c: [rng.randint(-6000, 6000) for _ in range(20 + 7 * c)] for c in range(4)}
    cfg = StreamConfig(rate=0, L=3, M=2, coef_set=0, **SWITCH_BASE)
    # each arm follows the previous take and comes before the window of its frame opens
    plan = [(4, PendingConfig(1, 3, 1, 1, 0x1C000), 5000),
            (7, PendingConfig(2, 4, 1, 2, 0x20000), 15000),
            (10, PendingConfig(0, 5, 4, 3, 0x14000), 25000)]
    model, x_i, x_q = switched_model(cfg, plan, 10, seed=5, taps=taps)
    assert not model.warnings
    want, n_out = expected_strobes(cfg, plan, taps, 10, x_i, x_q)
    got = [(s.cycle, s.i, s.q) for s in model.outputs(0, 10)]
    assert got == want
    assert n_out == [1260] * 5 + [840] * 3 + [1050] * 2
    assert model.switch_taken(0) == [1000 + f * SWITCH_P + 364 for f in (4, 7, 10)]


def test_switch_cadence_of_frames_around_the_switch():
    # 4/1 at 30.72 Msps has a strobe every 4 cycles, 3/2 at 122.88 Msps one at ceil(8k / 3)
    cfg = StreamConfig(rate=2, L=4, M=1, **SWITCH_BASE)
    taps = {0: [1 << 17], 1: [1 << 17]}
    model, _, _ = switched_model(cfg, [(4, PendingConfig(0, 3, 2, 1), 5000)], 3, seed=6, taps=taps)
    out = model.outputs(0, 3)
    pulse_s = 1000 + 4 * SWITCH_P
    before = [s.cycle for s in out if s.cycle < pulse_s + 364]
    after = [s.cycle for s in out if s.cycle >= pulse_s + 364]
    assert len(before) == 2 * 840 and len(after) == 1260
    # frame S - 1 runs on past the pulse of S with its own spacing
    last_old = before[840:]
    assert [b - a for a, b in zip(last_old, last_old[1:])] == [4] * 839
    assert last_old[-1] == pulse_s - SWITCH_P + 364 + 839 * 4 and last_old[-1] > pulse_s
    assert after[:5] == [pulse_s + 364 + c for c in (0, 3, 6, 8, 11)]
    assert after[-1] == pulse_s + 364 + -(-1259 * 8 // 3)


def test_switch_gain_follows_the_block():
    # an impulse at sample 0 of frame S: the K = 5 outputs at the end of frame S - 1 come from new blocks
    cfg = StreamConfig(rate=0, L=1, M=1, gain=0x20000, **{**SWITCH_BASE, "K": 5})
    taps = {0: [1 << 17] + [0] * 9, 1: [0] * 3 + [1 << 17] + [1 << 16] * 6}
    model = BbyModel(SWITCH_P)
    model.set_eaxc(0, 0, 0x100, 0)
    for coef_set, values in taps.items():
        model.set_coefficients(coef_set, values)
    model.enable(0, cfg, 100)
    for k in range(8):
        model.pulse(1000 + k * SWITCH_P)
    model.arm_switch(0, 4, PendingConfig(0, 1, 1, 1, 0x10000), 5000)
    samples = [(1000, -1000)] * 8
    for frame in (3, 4):
        data = ether(IqMessage(0x100, frame, frame, 0, 8, 0, samples).ecpri_bytes())
        model.add_frame(0, data, False, 1000 + frame * SWITCH_P + 300 - 6000)
    model.run(until=1000 + 7 * SWITCH_P)
    assert not model.warnings
    out = model.outputs(0, 3)
    n_out = SWITCH_P // 4
    # old taps pass frame 3 at gain 1 from output 0 less K; new blocks start 5 outputs before frame S
    frame3 = out[n_out:2 * n_out]
    assert [(s.i, s.q) for s in frame3[:3]] == [(1000, -1000)] * 3
    tail = [(s.i, s.q) for s in frame3[-5:]]
    # y2[m] = sum of h[t] x[840 + m - t], so y2[3] = x[840] and the rest add halves, all at gain one half
    assert tail == [(0, 0), (0, 0), (0, 0), (500, -500), (750, -750)]
    assert [(s.i, s.q) for s in out[2 * n_out:2 * n_out + 4]] == [(v, -v) for v in (1000, 1250, 1500, 1750)]


def send_at(model, seq, frame, index, count, arrival):
    data = ether(IqMessage(0x100, seq, frame, index, count, 0, [(1, 1)] * count).ecpri_bytes())
    model.add_frame(0, data, False, arrival)


def classed(model):
    return {seq: k for _, k, seq in model.classes(0)}


def test_switch_classes_around_the_switch():
    # 61.44 Msps (3,360 per frame) to 122.88 (6,720) at frame 5, to 30.72 (1,680) at 8 and back at 11;
    # the rate of a message only shows in the misplaced check and its lead
    cfg = StreamConfig(rate=1, packing=0, L=1, M=1, early=49152, late=12288, ta=300, arm=2)
    model = BbyModel(P)
    model.set_eaxc(0, 0, 0x100, 0)
    model.set_coefficients(0, [1 << 17])
    model.enable(0, cfg, 100)
    for k in range(14):
        model.pulse(1000 + k * P)

    def epoch(frame):
        return 1000 + frame * P

    plan = [(5, PendingConfig(0), 59760), (8, PendingConfig(2), 140000), (11, PendingConfig(0), 220000)]
    for frame, pending, when in plan:
        model.arm_switch(0, frame, pending, when)
    takes = [epoch(frame) + 364 for frame, _, _ in plan]
    cases = [
        # before the first arm, frame S is judged at 61.44
        (100, 5, 4000, 50000, CLASS_MISPLACED),
        (101, 5, 100, 50000, CLASS_EARLY),
        # armed: S and later at 122.88, S - 1 still at 61.44
        (11, 5, 4000, epoch(5) + 4000 * 4 + 300 - 30000, CLASS_ON_TIME),
        (10, 4, 3000, epoch(4) + 3000 * 8 + 300 - 13000, CLASS_ON_TIME),
        (12, 6, 3500, 130000, CLASS_ON_TIME),
        # taken: S - 1 kept at 61.44 by the boundary
        (102, 4, 3400, takes[0] + 1200, CLASS_MISPLACED),
        (13, 6, 4000, takes[0] + 2200, CLASS_ON_TIME),
        # second switch armed: frame 8 on at 30.72, frame 4 still at 61.44
        (103, 8, 2000, 202000, CLASS_MISPLACED),
        (104, 4, 3400, 150000, CLASS_MISPLACED),
        # second switch taken: frame 4 at the rate before boundary 5, frame 6 at the rate before boundary 8
        (105, 4, 3000, takes[1] + 1600, CLASS_LATE),
        (106, 4, 3400, takes[1] + 1700, CLASS_MISPLACED),
        (107, 6, 5000, takes[1] + 1800, CLASS_LATE),
        # third switch taken: boundary 5 is dropped, frame 4 is older than both and judged at 122.88
        (108, 4, 5000, takes[2] + 900, CLASS_LATE),
        (109, 9, 3000, takes[2] + 1000, CLASS_MISPLACED),
        (14, 12, 5000, epoch(12) + 5000 * 4 + 300 - 30000, CLASS_ON_TIME),
    ]
    for seq, frame, index, arrival, _ in cases:
        send_at(model, seq, frame, index, 100, arrival)
    model.run(until=epoch(13))
    assert not model.warnings
    assert model.switch_taken(0) == takes
    assert classed(model) == {seq: klass for seq, _, _, _, klass in cases}
    # the cases that tell the rates apart would go the other way at the other rate
    history = model.histories[0]
    assert history.rate_of(4, takes[1] + 1600) == 1 and history.rate_of(6, takes[1] + 1800) == 0
    assert history.rate_of(4, takes[2] + 900) == 0 and history.rate_of(9, takes[2] + 1000) == 2


def test_switch_class_near_the_arm_is_reported():
    cfg = StreamConfig(rate=1, packing=0, L=1, M=1, early=49152, late=12288, ta=300, arm=2)
    model = BbyModel(P)
    model.set_eaxc(0, 0, 0x100, 0)
    model.set_coefficients(0, [1 << 17])
    model.enable(0, cfg, 100)
    for k in range(8):
        model.pulse(1000 + k * P)
    model.arm_switch(0, 5, PendingConfig(0), 59760)
    send_at(model, 1, 5, 4000, 100, 59760 + 20)
    model.run(until=1000 + 7 * P)
    assert any("switch registers" in w for w in model.warnings)


def test_switch_boundary_dropped_far_back():
    # P = 1,024: 128 inputs per frame at 61.44 Msps and 256 at 122.88; the switch is taken at frame 12
    period = 1024
    cfg = StreamConfig(rate=1, packing=0, L=1, M=1, early=8192, late=4096, ta=100, arm=2)
    model = BbyModel(period)
    model.set_eaxc(0, 0, 0x100, 0)
    model.set_coefficients(0, [1 << 17])
    model.enable(0, cfg, 100)
    last = 12 + 40000 + 8
    for k in range(last):
        model.pulse(1000 + k * period)
    model.arm_switch(0, 12, PendingConfig(0), 3000)

    def pulse(frame):
        return 1000 + frame * period

    cases = [
        # a message of frame 11 is misplaced at 61.44 and late at 122.88
        (1, 11, pulse(12 + 16383) + 500, CLASS_MISPLACED),
        (2, 11, pulse(12 + 16384) + 500, CLASS_LATE),
        # from 32,769 frames on a boundary still kept would look ahead of every current frame
        (3, 12 + 32768 + 5, pulse(12 + 32768) + 500, CLASS_ON_TIME),
        (4, 12 + 32769 + 5, pulse(12 + 32769) + 500, CLASS_ON_TIME),
        (5, 12 + 40000 + 5, pulse(12 + 40000) + 500, CLASS_ON_TIME),
    ]
    for seq, frame, arrival, _ in cases:
        send_at(model, seq, frame & 0xFFFF, 200, 10, arrival)
    model.run(until=pulse(last - 1))
    assert not model.warnings
    assert classed(model) == {seq: klass for seq, _, _, klass in cases}
    [taken] = model.histories[0].switches
    assert taken.drop_time == pulse(12 + 16384)


def test_message_rate_rules():
    # FRAME_NOW 100, CFG at rate 0, boundaries 90 (rate 2 before) and 95 (rate 1 before)
    kept = [(90, 2), (95, 1)]
    assert [message_rate(f, 100, 0, None, kept) for f in (80, 89, 90, 94, 95, 101)] == [2, 2, 1, 1, 0, 0]
    assert [message_rate(f, 100, 0, (103, 1), kept) for f in (94, 102, 103, 200)] == [1, 0, 1, 1]
    assert message_rate(0xFFFE, 3, 0, (2, 1)) == 0 and message_rate(4, 0xFFFE, 0, (2, 1)) == 1
    assert [boundary_dropped(10, 10 + d) for d in (0, 16383, 16384, 32767, 32768)] == [False, False, True, True, False]
    assert boundary_dropped(0xFFF0, 0xFFF0 + 20000 & 0xFFFF)


def switch_plan_model(stop=None, reset=None):
    cfg = StreamConfig(rate=0, packing=0, L=3, M=2, early=9000, late=4096, ta=300, arm=2)
    model = BbyModel(SWITCH_P)
    model.set_coefficients(0, [1 << 17])
    model.set_coefficients(1, [1 << 16])
    model.enable(0, cfg, 100)
    for k in range(8):
        model.pulse(1000 + k * SWITCH_P)
    model.arm_switch(0, 4, PendingConfig(1, 3, 1, 1, 0x18000), 5000)
    if stop is not None:
        model.stop(0, stop)
    if reset is not None:
        model.radio_reset(reset)
    return model


def test_switch_taken_and_cancelled():
    take = 1000 + 4 * SWITCH_P + 364
    model = switch_plan_model()
    assert model.switch_taken(0) == [take] and model.switch_cancelled(0) == []
    assert model.config_at(0, take - 1).L == 3 and model.config_at(0, take - 1).M == 2
    after = model.config_at(0, take)
    assert (after.rate, after.L, after.M, after.coef_set, after.gain) == (1, 3, 1, 1, 0x18000)
    assert (after.K, after.late, after.ta, after.arm) == (0, 4096, 300, 2)
    # a stop or a radio reset up to the take cancels the switch, one after it does not
    for stop in (6000, take):
        model = switch_plan_model(stop=stop)
        assert model.switch_taken(0) == [] and model.switch_cancelled(0) == [stop]
        assert model.config_at(0, take + 100).L == 3 and model.config_at(0, take + 100).M == 2
    model = switch_plan_model(reset=take - 200)
    assert model.switch_taken(0) == [] and model.switch_cancelled(0) == [take - 200]
    model = switch_plan_model(stop=take + 1)
    assert model.switch_taken(0) == [take] and model.switch_cancelled(0) == []
    # a radio reset before the arm cancels nothing
    model = switch_plan_model(reset=4000)
    assert model.switch_taken(0) == [take]
    # after a new enable the arms of the earlier run are gone
    model = switch_plan_model(reset=4000)
    model.enable(0, model.configs[0], 6000)
    assert model.switch_taken(0) == [] and model.histories[0].switches == []


def test_switch_stop_drops_boundaries_and_disables():
    model = switch_plan_model(stop=1000 + 5 * SWITCH_P)
    model.set_eaxc(0, 0, 0x100, 0)
    send_at(model, 1, 3, 500, 10, 1000 + 5 * SWITCH_P + 100)
    model.run(until=1000 + 7 * SWITCH_P)
    assert classed(model) == {1: CLASS_DISABLED}
    assert model.switch_taken(0) == [1000 + 4 * SWITCH_P + 364]


def test_switch_refused_arm_is_reported():
    # frame 4 opens its receive window at 5,740, so an arm at 5,720 is accepted but too close to check
    cfg = StreamConfig(rate=0, packing=0, L=3, M=2, early=9000, late=4096, ta=300, arm=2)
    model = BbyModel(SWITCH_P)
    model.set_coefficients(0, [1 << 17])
    model.enable(0, cfg, 100)
    for k in range(8):
        model.pulse(1000 + k * SWITCH_P)
    model.arm_switch(0, 4, PendingConfig(0, 3, 2, 0), 5720)
    model.run(until=1000 + 7 * SWITCH_P)
    assert any(switch.REFUSE_WINDOW in w for w in model.warnings)


def test_switch_early_pulse_at_the_switch_is_never_exact():
    # the pulse of frame S comes 16 cycles early: 6 outputs of frame S - 1 are cut, within B = 14 of
    # either configuration, but the frames differ
    cfg = StreamConfig(rate=0, packing=0, L=3, M=2, early=9000, late=4096, ta=300, arm=2)
    pulses = [1000 + k * SWITCH_P for k in range(4)] + [1000 + k * SWITCH_P - 16 for k in range(4, 9)]
    results = {}
    for name, pending in (("switch", PendingConfig(1, 3, 1, 1)), ("same", PendingConfig(0, 3, 2, 0))):
        model = BbyModel(SWITCH_P)
        model.set_coefficients(0, [1 << 17])
        model.set_coefficients(1, [1 << 17])
        model.enable(0, cfg, 100)
        for cycle in pulses:
            model.pulse(cycle)
        model.arm_switch(0, 4, pending, 5000)
        model.run(until=pulses[-1])
        model.outputs(0, 4)
        results[name] = model
    [early] = results["switch"].early_pulses[0]
    assert (early.pulse, early.cut, early.exact) == (pulses[4], 6, False)
    [span] = results["switch"].guard_spans[0]
    # E = S0 + 2 (M + 1) ceil(C / L) + 160 with the old M = 2, which is later than with M = 1
    assert span.last == pulses[4] + 364 + 2 * 3 * 2 + 160
    [same] = results["same"].early_pulses[0]
    assert same.exact
    assert results["switch"].align_errors(0) == [pulses[4]]


def test_switch_underrun_bound_takes_the_later_end():
    # 60 cycles dry: 3/1 at 61.44 Msps gives E = b + ceil(60 x 2 / 6) + 160, 3/2 at 122.88 the later
    # b + ceil(60 x 3 / 5) + 160
    cfg = StreamConfig(rate=1, packing=0, L=3, M=1, early=9000, late=4096, ta=300, arm=2)
    model = BbyModel(SWITCH_P)
    model.set_coefficients(0, [1 << 17])
    model.enable(0, cfg, 100)
    for k in range(8):
        model.pulse(1000 + k * SWITCH_P)
    model.arm_switch(0, 4, PendingConfig(0, 3, 2, 0), 5000)
    start = 1000 + 4 * SWITCH_P + 364 - 150
    model.underrun(0, start, start + 60)
    model.run(until=1000 + 7 * SWITCH_P)
    model.outputs(0, 4)
    [span] = model.guard_spans[0]
    assert span.last == start + 60 + 36 + 160
    alone = BbyModel(SWITCH_P)
    alone.set_coefficients(0, [1 << 17])
    alone.enable(0, cfg, 100)
    for k in range(8):
        alone.pulse(1000 + k * SWITCH_P)
    alone.underrun(0, start - 2 * SWITCH_P, start - 2 * SWITCH_P + 60)
    alone.run(until=1000 + 7 * SWITCH_P)
    alone.outputs(0, 4)
    assert alone.guard_spans[0][0].last == start - 2 * SWITCH_P + 60 + 20 + 160


def test_switch_take_earliest_from_the_flag_write():
    # write + 2 for the crossing + (M + 1) + 16 from the grant to the landing, never before the first strobe
    assert switch.earliest_take(500, None, 2) == 500
    assert switch.earliest_take(500, 470, 2) == 500
    assert switch.earliest_take(500, 490, 2) == 490 + 2 + 3 + 16
    assert switch.earliest_take(500, 490, 1) == 490 + 2 + 2 + 16
    first_strobe = 1000 + 4 * SWITCH_P + 364
    model = switch_plan_model()
    model.flag_written(0, 4, first_strobe - 200)
    assert model.switch_taken(0) == [first_strobe]
    # the switch goes to 3/1, so M + 1 = 2
    model = switch_plan_model()
    model.flag_written(0, 4, first_strobe + 100)
    take = first_strobe + 100 + 2 + 2 + 16
    assert model.switch_taken(0) == [take]
    assert model.config_at(0, take - 1).M == 2 and model.config_at(0, take).M == 1
    # a flag write of another frame leaves the take alone
    model = switch_plan_model()
    model.flag_written(0, 5, first_strobe + 100)
    assert model.switch_taken(0) == [first_strobe]


def test_switch_take_window_from_the_underrun_span():
    # 3/2 at 122.88 Msps goes to 3/1 at 61.44 Msps at frame 4, both with a strobe at ceil(8k / 3), and the
    # FIFO runs dry from 50 cycles before the first strobe of frame 4 to 100 after it
    first_strobe = 1000 + 4 * SWITCH_P + 364
    start, end = first_strobe - 50, first_strobe + 100

    def built(underrun, written):
        model = switch_plan_model()
        if underrun is not None:
            model.underrun(0, *underrun)
        if written is not None:
            model.flag_written(0, 4, written)
        model.run(until=1000 + 7 * SWITCH_P)
        return model

    model = built((start, end), end + 10)
    with pytest.raises(RuntimeError):
        model.switch_take_windows(0)
    model.outputs(0, 4)
    # E = b + ceil(150 x 3 / 5) + 160 with the old 3/2, later than b + ceil(150 x 2 / 6) + 160 with 3/1
    last = end + 90 + 160
    frame_s = [first_strobe + -(-8 * k // 3) for k in range(1260)]
    refill = next(c for c in frame_s if c > last)
    latest = next(c for c in frame_s if c > refill)
    assert latest == first_strobe + 355
    assert model.switch_take_windows(0) == [(end + 10 + 2 + 2 + 16, latest)]
    assert model.switch_taken(0) == [end + 30]
    # with the inputs in the FIFO the take is the first strobe exactly
    model = built(None, None)
    model.outputs(0, 4)
    assert model.switch_take_windows(0) == [(first_strobe, first_strobe)]
    # an underrun that ends before frame S leaves the first strobe to carry its output
    model = built((first_strobe - 1500, first_strobe - 1400), None)
    model.outputs(0, 4)
    assert model.switch_take_windows(0) == [(first_strobe, first_strobe)]


# Engine budget and arm checks

def test_largest_rate_examples():
    three_halves = StreamConfig(rate=0, L=3, M=2)
    eighth = Fraction(1, 8)
    assert largest_rate(three_halves, PendingConfig(0, 3, 2, 5)) == eighth
    assert largest_rate(three_halves, PendingConfig(1, 3, 1)) == eighth
    assert switch.block_rate(1, 1) == eighth
    # 4/1 at 30.72 Msps to 3/2: r_old 1/16, r_junction 4 / (16 x 3) = 1/12, r_new 1/8
    assert largest_rate(StreamConfig(rate=2, L=4, M=1), PendingConfig(0, 3, 2)) == eighth
    # 3/2 to 4/1 at 30.72 Msps: the junction sets the rate, 3 / (8 x 4) = 3/32 is below 1/8
    assert largest_rate(three_halves, PendingConfig(2, 4, 1)) == eighth
    assert largest_rate(StreamConfig(rate=2, L=8, M=1), PendingConfig(2, 1, 1)) == Fraction(1, 2)


def test_budget_examples():
    three_halves = StreamConfig(rate=0, L=3, M=2)
    arming = (StreamConfig(rate=2, L=2, M=1), PendingConfig(0, 2, 1))
    assert budget_ok([(three_halves, None)] * 8)
    assert budget_ok([(three_halves, PendingConfig(1, 3, 1))] * 8)
    assert budget_ok([(three_halves, None)] * 6 + [arming])
    assert not budget_ok([(three_halves, None)] * 7 + [arming])
    assert budget_ok([(three_halves, None)] * 7 + [(arming[0], None)])


ARM_CFG = StreamConfig(rate=0, packing=0, L=3, M=2, K=5, early=49152, late=12288, ta=300, arm=2)
ARM_TAPS = [48, 40, 0, 49, 1, 0, 0, 0]


def refusals(cfg=ARM_CFG, pending=PendingConfig(1, 3, 1, 1), period=P, frame_now=10, ahead=3, started=True,
             view=None, others=(), armed=False, running=True):
    epoch = 1000 + 10 * P
    view = epoch + 100 if view is None else view
    return arm_refusals(cfg, pending, ARM_TAPS, period, frame_now, (frame_now + ahead) & 0xFFFF, started, epoch,
                        view, list(others), armed, running)


def test_arm_accepted():
    assert refusals() == []
    assert refusals(ahead=32767, cfg=StreamConfig(**{**ARM_CFG.__dict__, "early": 20000})) == []
    assert refusals(pending=PendingConfig(0, 1, 1, 4)) == []


@pytest.mark.parametrize("change,reasons", [
    (dict(running=False), [switch.REFUSE_NOT_RUNNING]),
    (dict(armed=True), [switch.REFUSE_ARMED]),
    (dict(pending=PendingConfig(1, 0, 1, 1)), [switch.REFUSE_RATIO]),
    (dict(pending=PendingConfig(1, 2, 4, 1)), [switch.REFUSE_RATIO]),
    (dict(pending=PendingConfig(1, 3, 9, 1)), [switch.REFUSE_RATIO]),
    (dict(pending=PendingConfig(3, 3, 1, 1)), [switch.REFUSE_RATE]),
    (dict(pending=PendingConfig(1, 3, 1, 2)), [switch.REFUSE_TAPS]),
    (dict(pending=PendingConfig(1, 3, 1, 3)), [switch.REFUSE_TAPS]),
    (dict(pending=PendingConfig(0, 5, 1, 1)), [switch.REFUSE_OUTPUT_RATE]),
    (dict(pending=PendingConfig(0, 1, 3, 1), period=P + 64), [switch.REFUSE_PERIOD]),
    (dict(cfg=StreamConfig(**{**ARM_CFG.__dict__, "late": 2061})), [switch.REFUSE_DELAY]),
    (dict(ahead=1, cfg=StreamConfig(**{**ARM_CFG.__dict__, "early": 20000})), [switch.REFUSE_DISTANCE]),
    (dict(ahead=0x8000), [switch.REFUSE_DISTANCE, switch.REFUSE_WINDOW]),
    (dict(started=False, cfg=StreamConfig(**{**ARM_CFG.__dict__, "arm": 13})), [switch.REFUSE_ARM_FRAME]),
    (dict(view=1000 + 13 * P + 300 - 49152), [switch.REFUSE_WINDOW]),
    (dict(others=[(StreamConfig(rate=0, L=3, M=2), None)] * 8), [switch.REFUSE_BUDGET]),
])
def test_arm_refusal_reasons(change, reasons):
    assert refusals(**change) == reasons


def test_arm_refusal_edges():
    # one cycle before the window opens, a late arm frame one frame before S, L = M x cps, K exactly covered
    assert refusals(view=1000 + 13 * P + 300 - 49152 - 1) == []
    assert refusals(started=False, cfg=StreamConfig(**{**ARM_CFG.__dict__, "arm": 12})) == []
    assert refusals(pending=PendingConfig(0, 4, 1, 1)) == []
    assert refusals(cfg=StreamConfig(**{**ARM_CFG.__dict__, "late": 2062})) == []
    seven = [(StreamConfig(rate=0, L=3, M=2), None)] * 7
    assert refusals(others=seven) == []
    # the spec's full engine: six 3/2 streams and 2/1 at 30.72 Msps arming 2/1 at 122.88 Msps
    arming = StreamConfig(**{**ARM_CFG.__dict__, "rate": 2, "L": 2, "M": 1})
    assert refusals(cfg=arming, pending=PendingConfig(0, 2, 1, 1), others=seven[:6]) == []
    assert refusals(cfg=arming, pending=PendingConfig(0, 2, 1, 1), others=seven) == [switch.REFUSE_BUDGET]
    # another stream's armed switch counts at its largest rate
    assert refusals(others=seven[:6] + [(StreamConfig(rate=2, L=2, M=1), PendingConfig(0, 2, 1))]) == [
        switch.REFUSE_BUDGET]


def test_pending_register_word():
    import sys
    from pathlib import Path
    tb = str(Path(__file__).resolve().parent.parent / "tb")
    if tb not in sys.path:
        sys.path.insert(0, tb)
    import regs
    pending = PendingConfig(rate=2, L=5, M=7, coef_set=6, gain=0x1234, phase=6)
    assert regs.pending_word(pending) == 0x06006752
    assert regs.pending_word(PendingConfig()) == 0x110
    switched = 0x07007FF3
    assert pending.applied_to(ARM_CFG).cfg_word() & ~switched == ARM_CFG.cfg_word() & ~switched
    assert pending.applied_to(ARM_CFG).cfg_word() & switched == regs.pending_word(pending)
    assert regs.ID_VALUE == 0x42424A14 and regs.SWITCH_ARM == 1 << 31


def test_switch_decision_need_across_the_flag():
    # 3/5 at 30.72 Msps has D = 9, so the last four inputs of frame S - 1 fall past its own outputs and are
    # first read by the new 1/1 blocks
    cfg = StreamConfig(rate=2, packing=0, L=3, M=5, K=0, early=9000, late=4096, ta=300, arm=2)
    model = BbyModel(SWITCH_P)
    model.set_coefficients(0, [1 << 17] * 12)
    model.enable(0, cfg, 100)
    for k in range(8):
        model.pulse(1000 + k * SWITCH_P)
    model.arm_switch(0, 4, PendingConfig(2, 1, 1, 0), 5000)
    model.run(until=1000 + 7 * SWITCH_P)
    state = model.streams[0]
    flag = 2 * 210
    assert state.position(4, 0) == flag and state.position(5, 3) == flag + 213

    # newest input of z[J]: floor((m M - D) / L) past the flag of its segment
    def newest(J):
        if J < 2 * 126:
            return (J * 5 - 9) // 3
        return flag + (J - 2 * 126)

    def strobe(J):
        rel = 0 if J < 126 else 1 if J < 252 else 2 + (J - 252) // 210
        k = J if rel == 0 else J - 126 if rel == 1 else (J - 252) % 210
        frame_cfg = cfg if rel < 2 else PendingConfig(2, 1, 1).applied_to(cfg)
        return 1000 + (2 + rel) * SWITCH_P + 364 + -(-k * frame_cfg.M * frame_cfg.cps // frame_cfg.L)

    for position in list(range(flag - 8, flag + 4)) + [5, 100, flag + 300]:
        first = next(J for J in range(2000) if newest(J) >= position)
        assert state.need(position) == strobe(first), position
    assert state.need(flag - 4) == state.need(flag - 1) == strobe(252)
    assert state.need(flag - 5) == strobe(251)


def test_switch_zero_fill_counts_by_frame_rate():
    # no message at all: every position is zero-filled once its gate, air - late + 128, has passed
    cfg = StreamConfig(rate=1, packing=0, L=1, M=1, early=9000, late=4096, ta=300, arm=2)
    model = BbyModel(SWITCH_P)
    model.set_coefficients(0, [1 << 17])
    model.enable(0, cfg, 100)
    for k in range(9):
        model.pulse(1000 + k * SWITCH_P)
    model.arm_switch(0, 4, PendingConfig(0), 5000)
    model.arm_switch(0, 7, PendingConfig(2), 1000 + 4 * SWITCH_P + 800)
    model.run(until=1000 + 8 * SWITCH_P)
    gates = []
    for frame in range(2, 9):
        cps = 8 if frame < 4 else 4 if frame < 7 else 16
        gates += [1000 + frame * SWITCH_P + n * cps + 300 - 4096 + 128 for n in range(SWITCH_P // cps)]
    assert not model.warnings
    for t in range(1000 + 2 * SWITCH_P, 1000 + 8 * SWITCH_P, 397):
        assert model.stream_counters(0, t)[7] == sum(1 for gate in gates if gate <= t), t
    state = model.streams[0]
    assert [state.layout.frame_start(rel) for rel in range(6)] == [0, 420, 840, 1680, 2520, 3360]
    # a zero run stops at the end of its frame
    assert all(state.layout.locate(start)[0] == state.layout.locate(start + count - 1)[0]
               for start, count in state.zero_runs)
    assert {start for start, _ in state.zero_runs} >= {0, 420, 840, 1680, 2520, 3360}


# Phase of the output commutator

from math import gcd  # noqa: E402

import control  # noqa: E402
from control import enable_refusals  # noqa: E402
from resampler import outputs_from_flag  # noqa: E402

COPRIME = [(L, M) for L in range(1, 9) for M in range(1, 9) if gcd(L, M) == 1]


def phase_reference(taps, x, L, M, phase):
    """upfirdn of the set preceded by D + phase zeros, computed by scipy in float64."""
    padded = np.concatenate([np.zeros(prefix_delay(L, M) + phase), np.asarray(taps, dtype=np.float64)])
    return upfirdn(padded, np.asarray(x, dtype=np.float64), L, M)


def test_phase_example_of_the_specification():
    assert prefix_delay(3, 2) == 3
    assert upfirdn_exact([1, 2, 3], [1], 3, 2, 5) == [0, 0, 2, 0, 0]
    assert upfirdn_exact([1, 2, 3], [1], 3, 2, 5, phase=1) == [0, 0, 1, 3, 0]
    for phase, want in ((0, [0, 0, 2, 0, 0]), (1, [0, 0, 1, 3, 0])):
        reference = [int(v) for v in phase_reference([1, 2, 3], [1], 3, 2, phase)]
        assert reference + [0] * (5 - len(reference)) == want
        assert list(upfirdn_int64([1, 2, 3], [1], 3, 2, 5, phase)) == want


@pytest.mark.parametrize("L,M", COPRIME)
def test_phase_impulse_matches_scipy(L, M):
    # distinct taps, so every nonzero output names the tap it came from
    taps = list(range(1, 17))
    x = [1] + [0] * 7
    D = prefix_delay(L, M)
    for phase in range(M):
        reference = phase_reference(taps, x, L, M, phase)
        exact = upfirdn_exact(taps, x, L, M, len(reference), phase)
        assert exact == [int(v) for v in reference], phase
        assert list(upfirdn_int64(taps, x, L, M, len(exact), phase)) == exact
        # output n comes from branch (nM - D - phase) mod L, here from tap nM - D - phase itself
        for n, value in enumerate(exact):
            t = n * M - D - phase
            assert value == (taps[t] if 0 <= t < len(taps) else 0), (phase, n)
            if value:
                assert (value - 1) % L == (n * M - D - phase) % L


@pytest.mark.parametrize("L,M", COPRIME)
def test_phase_random_matches_scipy(L, M):
    rng = np.random.default_rng(100 + L * 10 + M)
    x = rng.integers(-32768, 32768, 200)
    for phase in range(M):
        taps = rng.integers(-(1 << 17), 1 << 17, 48 - phase)
        reference = phase_reference(taps, x, L, M, phase)
        n = len(reference)
        exact = upfirdn_exact(taps, x, L, M, n, phase)
        assert exact == [int(v) for v in reference]
        assert list(upfirdn_int64(taps, x, L, M, n, phase)) == exact
        # phase steps are samples of the interpolated rate: y at phase p is the phase-0 interpolation at nM - p
        padded = np.concatenate([np.zeros(prefix_delay(L, M)), taps.astype(np.float64)])
        interpolated = upfirdn(padded, x.astype(np.float64), L, 1)
        later = [int(interpolated[k * M - phase]) if 0 <= k * M - phase < len(interpolated) else 0
                 for k in range(n)]
        assert exact == later


@pytest.mark.parametrize("L,M,phase,flag", [(3, 2, 1, 841), (5, 4, 3, 630), (2, 7, 6, 421), (1, 8, 7, 420),
                                            (7, 8, 5, 425), (8, 3, 2, 100)])
def test_phase_outputs_from_flag(L, M, phase, flag):
    rng = random.Random(L * 100 + M * 10 + phase)
    taps = [rng.randint(-6000, 6000) for _ in range(48 - phase)]
    x = [rng.randint(-3000, 3000) for _ in range(2400)]
    got = list(outputs_from_flag(taps, x, L, M, flag, 120, phase))
    assert got == direct_sum(taps, x, L, M, flag, 120, phase)
    # the form of the specification: x preceded by z zeros, u from scipy, y2[m] = u[m + L j' / M]
    pad = (-flag) % M
    u = phase_reference(taps, [0] * pad + x, L, M, phase)
    start = L * (flag + pad) // M
    assert got == [int(v) for v in u[start:start + 120]]
    assert any(got)


def two_stream_model(cfg_of, samples, frames=2):
    """Streams 0 and 1 fed the same samples on every position of `frames` frames, on ports 0 and 1."""
    model = BbyModel(SWITCH_P)
    for stream in (0, 1):
        model.set_eaxc(stream, 0, 0x100 + stream, stream)
        model.enable(stream, cfg_of[stream], 100)
    for k in range(frames + 5):
        model.pulse(1000 + k * SWITCH_P)
    cfg = cfg_of[0]
    n_in = cfg.n_in(SWITCH_P)
    seq = 0
    for rel in range(frames):
        frame = cfg.arm + rel
        for index in range(0, n_in, 120):
            chunk = samples[rel * n_in + index:rel * n_in + index + 120]
            for stream in (0, 1):
                data = ether(IqMessage(0x100 + stream, seq & 0xFF, frame, index, len(chunk), 0, chunk).ecpri_bytes())
                model.add_frame(stream, data, False, 1000 + frame * SWITCH_P + index * cfg.cps + cfg.ta - 6000 + stream)
            seq += 1
    return model


def test_phase_side_by_side_in_the_model():
    # 3/2 from 122.88 Msps at phase 1 beside phase 0, the same set, gain and inputs
    rng = random.Random(12)
    base = StreamConfig(rate=0, packing=0, L=3, M=2, coef_set=0, K=2, early=9000, late=4096, ta=300, arm=2,
                        gain=0x1E000)
    shifted = StreamConfig(**{**base.__dict__, "phase": 1})
    n_in = base.n_in(SWITCH_P)
    samples = [(rng.randint(-12000, 12000), rng.randint(-12000, 12000)) for _ in range(2 * n_in)]
    from resampler import design_taps
    taps = design_taps(3, 2, 47)
    model = two_stream_model({0: base, 1: shifted}, samples)
    model.set_coefficients(0, taps)
    model.run(until=1000 + 6 * SWITCH_P)
    assert not model.warnings
    outs = {s: model.outputs(s, 2) for s in (0, 1)}
    assert [o.cycle for o in outs[0]] == [o.cycle for o in outs[1]]
    for stream, cfg in ((0, base), (1, shifted)):
        for part, column in ((0, "i"), (1, "q")):
            y = phase_reference(taps, [s[part] for s in samples], 3, 2, cfg.phase)[cfg.K:cfg.K + len(outs[stream])]
            want = [aligned(int(v), cfg.gain) for v in y]
            assert [getattr(o, column) for o in outs[stream]] == want
    differ = sum(1 for a, b in zip(outs[0], outs[1]) if (a.i, a.q) != (b.i, b.q))
    assert differ > 0.9 * len(outs[0])


def test_phase_switch_alone():
    rng = random.Random(21)
    taps = {0: [rng.randint(-6000, 6000) for _ in range(47)]}
    cfg = StreamConfig(rate=0, L=3, M=2, coef_set=0, **SWITCH_BASE)
    pending = PendingConfig(0, 3, 2, 0, cfg.gain, phase=1)
    plan = [(4, pending, 5000)]
    model, x_i, x_q = switched_model(cfg, plan, 4, seed=22, taps=taps)
    assert not model.warnings
    want, n_out = expected_strobes(cfg, plan, taps, 4, x_i, x_q)
    got = [(s.cycle, s.i, s.q) for s in model.outputs(0, 4)]
    assert got == want
    assert model.switch_taken(0) == [1000 + 4 * SWITCH_P + 300 + 64]
    assert model.config_at(0, 1000 + 5 * SWITCH_P).cfg_word() == cfg.cfg_word() | 1 << 24

    # scipy's upfirdn on the old set up to the flag and on the new one from it, as the specification puts it
    flag = 2 * n_out[0] * 2 // 3
    flag_out = 2 * n_out[0]
    for part, x in ((1, x_i), (2, x_q)):
        y1 = phase_reference(taps[0], x, 3, 2, 0)[:flag_out]
        u = phase_reference(taps[0], [0] * ((-flag) % 2) + x, 3, 2, 1)
        start = 3 * (flag + (-flag) % 2) // 2
        z = list(y1) + list(u[start:start + sum(n_out) - flag_out + cfg.K])
        assert [s[part] for s in got] == [aligned(int(v), cfg.gain) for v in z[cfg.K:cfg.K + len(got)]]

    # the cadence is the same as without the switch, and the outputs change from the new blocks on
    still, _, _ = switched_model(cfg, [], 4, seed=22, taps=taps)
    before = [(s.cycle, s.i, s.q) for s in still.outputs(0, 4)]
    assert [s[0] for s in before] == [s[0] for s in got]
    first_new = flag_out - cfg.K
    assert got[:first_new] == before[:first_new]
    assert sum(1 for a, b in zip(got[first_new:], before[first_new:]) if a != b) > 0.9 * (len(got) - first_new)


def test_phase_is_a_switched_field():
    assert StreamConfig(phase=1).pending() != StreamConfig().pending()
    assert PendingConfig(phase=2).applied_to(StreamConfig(M=3)).phase == 2
    assert StreamConfig(phase=7).cfg_word() == 0x07000110


def test_early_pulse_at_a_phase_switch_is_never_exact():
    cfg = StreamConfig(rate=0, L=3, M=2, coef_set=0, **SWITCH_BASE)
    model = BbyModel(SWITCH_P)
    model.set_coefficients(0, [1 << 17] * 20)
    model.enable(0, cfg, 100)
    pulses = [1000 + k * SWITCH_P for k in range(4)] + [1000 + 4 * SWITCH_P - 24 + k * SWITCH_P for k in range(4)]
    for cycle in pulses:
        model.pulse(cycle)
    model.arm_switch(0, 4, PendingConfig(0, 3, 2, 0, cfg.gain, phase=1), 5000)
    model.run(until=pulses[-1])
    model.outputs(0, 4)
    assert [(e.cut, e.exact) for e in model.early_pulses[0]] == [(9, False)]

    alone = BbyModel(SWITCH_P)
    alone.set_coefficients(0, [1 << 17] * 20)
    alone.enable(0, cfg, 100)
    for cycle in pulses:
        alone.pulse(cycle)
    alone.run(until=pulses[-1])
    alone.outputs(0, 4)
    assert [(e.cut, e.exact) for e in alone.early_pulses[0]] == [(9, True)]


# Phase in the arm and enable checks

PHASE_TAPS = [48, 40, 0, 49, 1, 46, 47, 0]


def phase_refusals(pending, taps=PHASE_TAPS):
    epoch = 1000 + 10 * P
    return arm_refusals(ARM_CFG, pending, taps, P, 10, 13, True, epoch, epoch + 100, [], False, True)


@pytest.mark.parametrize("pending,reasons", [
    (PendingConfig(1, 3, 1, 1, phase=1), [switch.REFUSE_PHASE]),
    (PendingConfig(0, 3, 2, 1, phase=2), [switch.REFUSE_PHASE]),
    (PendingConfig(0, 3, 2, 0, phase=1), [switch.REFUSE_PHASE]),
    (PendingConfig(0, 2, 3, 6, phase=2), [switch.REFUSE_PHASE]),
    (PendingConfig(0, 1, 8, 1, phase=7), []),
    (PendingConfig(0, 3, 2, 1, phase=1), []),
    (PendingConfig(0, 2, 3, 5, phase=2), []),
    (PendingConfig(0, 3, 2, 0, phase=0), []),
    # an M or a set that is refused on its own is not judged again by the phase
    (PendingConfig(1, 0, 1, 1, phase=3), [switch.REFUSE_RATIO]),
    (PendingConfig(1, 3, 1, 3, phase=1), [switch.REFUSE_TAPS]),
], ids=["M_of_1", "phase_of_M", "set_of_48_at_1", "over_48_by_one", "phase_7_of_8", "phase_of_M_less_1",
        "exactly_48", "set_of_48_at_0", "bad_ratio_only", "bad_set_only"])
def test_arm_refusal_of_the_phase(pending, reasons):
    assert phase_refusals(pending) == reasons


ENABLE_P = 13440
ENABLE_CFG = StreamConfig(rate=1, packing=0, L=2, M=3, coef_set=0, K=0, early=49152, late=12288, ta=500, arm=3)
ENABLE_TAPS = [24, 0, 0, 0, 0, 46, 47, 48]


def enable_reasons(taps=ENABLE_TAPS, frame_now=0, running=(), period=ENABLE_P, **change):
    return enable_refusals(StreamConfig(**{**ENABLE_CFG.__dict__, **change}), taps, period, frame_now,
                           list(running))


def test_enable_accepted():
    assert enable_reasons() == []
    assert enable_reasons(phase=2) == []
    assert enable_reasons(coef_set=5, phase=2) == []
    assert enable_reasons(coef_set=7, phase=0) == []
    assert enable_reasons(arm=0x8002, frame_now=3) == []
    three_halves = StreamConfig(rate=0, L=3, M=2)
    assert enable_reasons(rate=0, L=3, M=2, running=[(three_halves, None)] * 7) == []


@pytest.mark.parametrize("change,reasons", [
    (dict(L=0), [switch.REFUSE_RATIO]),
    (dict(M=9), [switch.REFUSE_RATIO]),
    (dict(L=4, M=6), [switch.REFUSE_RATIO]),
    (dict(rate=3), [switch.REFUSE_RATE]),
    (dict(packing=3), [control.REFUSE_PACKING]),
    (dict(coef_set=1), [switch.REFUSE_TAPS]),
    (dict(phase=3), [switch.REFUSE_PHASE]),
    (dict(phase=7), [switch.REFUSE_PHASE]),
    (dict(coef_set=6, phase=2), [switch.REFUSE_PHASE]),
    (dict(coef_set=7, phase=1), [switch.REFUSE_PHASE]),
    (dict(L=8, M=1, rate=0), [switch.REFUSE_OUTPUT_RATE]),
    (dict(period=ENABLE_P + 8), [switch.REFUSE_PERIOD]),
    (dict(late=2047, early=5000), [control.REFUSE_LIMITS, switch.REFUSE_DELAY]),
    (dict(early=12288), [control.REFUSE_LIMITS]),
    (dict(K=2, late=2048 + 23), [switch.REFUSE_DELAY]),
    (dict(ta=ENABLE_P - 64), [control.REFUSE_ADVANCE]),
    (dict(arm=1), [control.REFUSE_ARM]),
    (dict(arm=0x8001), [control.REFUSE_ARM]),
    (dict(running=[(StreamConfig(rate=0, L=1, M=1), None)] * 4), [switch.REFUSE_BUDGET]),
    (dict(running=[(StreamConfig(rate=0, L=3, M=2), None)] * 7
           + [(StreamConfig(rate=1, L=3, M=1), PendingConfig(0, 3, 1))]), [switch.REFUSE_BUDGET]),
])
def test_enable_refusal_reasons(change, reasons):
    assert enable_reasons(**change) == reasons


def test_enable_refused_while_not_stopped():
    cfg = StreamConfig(**ENABLE_CFG.__dict__)
    assert enable_refusals(cfg, ENABLE_TAPS, ENABLE_P, 0, stopped=False) == [control.REFUSE_NOT_STOPPED]
    assert enable_refusals(cfg, ENABLE_TAPS, ENABLE_P, 0, busy=True) == [control.REFUSE_NOT_STOPPED]


# Fragment reassembly

import reassembly  # noqa: E402
from ecpri import RX_ACCEPTED, RX_FRAGMENTED, RX_MALFORMED, RX_UNKNOWN_EAXC, fragment_bytes  # noqa: E402
from reassembly import (DUPLICATE, ENTRY_DROPPED, FRAGMENT_DROPPED, LENGTH, MALFORMED, NOT_RUNNING,  # noqa: E402
                        REASSEMBLED, STALE, STOPPED, TABLE_FULL, TIMEOUT, BEHIND)


def iq_message(seq, frame, index, count, packing=0, seed=0):
    rng = random.Random(seq * 7 + seed)
    if packing == PACK_16:
        return IqMessage(0x100, seq, frame, index, count, packing,
                         [(rng.randint(-32768, 32767), rng.randint(-32768, 32767)) for _ in range(count)])
    top = 1 << (ecpri.MANTISSA_BITS[packing] - 1)
    samples = [(rng.randrange(-top, top), rng.randrange(-top, top)) for _ in range(count)]
    shifts = [rng.randint(0, 16 - ecpri.MANTISSA_BITS[packing]) for _ in range(count // 12)]
    return IqMessage(0x100, seq, frame, index, count, packing, samples, shifts)


def decoded(message):
    return unpack_samples(message.packing, message.sample_bytes(), message.count)[0]


def reasm_model(cfg=CFG, enable=100, reassembly_on=True):
    model = build_model(cfg, enable=enable)
    if reassembly_on:
        model.set_reassembly(True, 50)
    return model


def send_fragments(model, message, cuts, arrivals, ports=None, order=None):
    """Sends the fragments of message split at cuts; arrivals[k] and ports[k] are those of subsequence k."""
    parts = message.fragments(cuts)
    ports = ports or [0] * len(parts)
    for k in order if order is not None else range(len(parts)):
        model.add_frame(ports[k], ether(parts[k]), False, arrivals[k])
    return parts


def outcomes(model, kind=None):
    return [(e.kind, e.reason, e.seq) for e in model.reassembly_events() if kind is None or e.kind == kind]


def test_fragment_parse_rules():
    rows = table((0, (True, 0x100, 4)))
    packing = {4: PACK_16}
    message = iq_message(9, 3, 40, 20)
    first, second = message.fragments([33])
    parsed = parse_frame(ether(first), False, rows, packing, reassembly=True)
    assert (parsed.outcome, parsed.fragment, parsed.subseq, parsed.last) == (RX_ACCEPTED, True, 0, False)
    assert (parsed.stream, parsed.seq, parsed.frame, parsed.index, parsed.count) == (4, 9, 3, 40, 20)
    assert parsed.body == message.sample_bytes()[:33]
    parsed = parse_frame(ether(second), False, rows, packing, reassembly=True)
    assert (parsed.outcome, parsed.subseq, parsed.last, parsed.frame) == (RX_ACCEPTED, 1, True, None)
    assert parsed.body == message.sample_bytes()[33:]
    # the bit clear: fragmented, also for a later fragment whose bytes 8 to 23 hold samples
    for part in (first, second):
        assert parse_frame(ether(part), False, rows, packing).outcome == RX_FRAGMENTED
    assert parse_frame(ether(second), False, table(), packing, reassembly=True).outcome == RX_UNKNOWN_EAXC
    assert parse_frame(ether(second), False, table(), packing).outcome == RX_FRAGMENTED


@pytest.mark.parametrize("case", ["subseq_32", "no_sample_byte", "no_sample_byte_later", "count_8192",
                                  "count_zero", "bfp_count", "packing_mismatch", "short_frame", "long_payload",
                                  "shift_in_fragment_0", "index_high"])
def test_fragment_malformed(case):
    rows = table((0, (True, 0x100, 4)))
    packing = {4: PACK_BFP9 if case == "packing_mismatch" else PACK_16}
    message = iq_message(9, 3, 40, 24, PACK_16)
    part = message.sample_bytes()[:10]
    data = {
        "subseq_32": lambda: fragment_bytes(message, 32, False, part),
        "no_sample_byte": lambda: fragment_bytes(message, 0, False, b""),
        "no_sample_byte_later": lambda: fragment_bytes(message, 3, True, b""),
        "count_8192": lambda: fragment_bytes(IqMessage(0x100, 9, 3, 0, 8192, 0), 0, False, part),
        "count_zero": lambda: fragment_bytes(IqMessage(0x100, 9, 3, 0, 0, 0), 0, False, part),
        "bfp_count": lambda: fragment_bytes(IqMessage(0x100, 9, 3, 0, 13, PACK_BFP9), 0, False, part),
        "packing_mismatch": lambda: fragment_bytes(message, 0, False, part),
        "short_frame": lambda: fragment_bytes(message, 2, False, bytes(100), size=4 + 120),
        "long_payload": lambda: fragment_bytes(message, 2, False, bytes(1493)),
        "shift_in_fragment_0": lambda: fragment_bytes(IqMessage(0x100, 9, 3, 0, 24, PACK_BFP9), 0, False,
                                                      bytes(28) + bytes([8]) + bytes(3)),
        "index_high": lambda: fragment_bytes(IqMessage(0x100, 9, 3, 1 << 24, 24, 0), 0, False, part),
    }[case]()
    assert parse_frame(ether(data), False, rows, packing, reassembly=True).outcome == RX_MALFORMED
    assert parse_frame(ether(data), False, rows, packing).outcome == RX_MALFORMED


def test_fragment_limits_accepted():
    rows = table((0, (True, 0x100, 4)))
    message = iq_message(9, 3, 40, 24, PACK_16)
    largest = [fragment_bytes(IqMessage(0x100, 9, 3, 0, 8191, 0), 0, False, bytes(1476)),
               fragment_bytes(message, 31, True, bytes(1492)), fragment_bytes(message, 1, False, b"\x01")]
    for data in largest:
        assert parse_frame(ether(data), False, rows, {4: 0}, reassembly=True).outcome == RX_ACCEPTED
    # a shift byte of a later fragment is not checked, and padding of a 60-byte frame is allowed
    bfp = fragment_bytes(IqMessage(0x100, 9, 3, 0, 24, PACK_BFP9), 1, True, bytes([15]) + bytes(27))
    assert parse_frame(ether(bfp), False, rows, {4: PACK_BFP9}, reassembly=True).outcome == RX_ACCEPTED
    short = ether(fragment_bytes(message, 1, True, b"\x05"))
    assert len(short) == 60
    assert parse_frame(short, False, rows, {4: 0}, reassembly=True).outcome == RX_ACCEPTED
    assert parse_frame(short + b"\0", False, rows, {4: 0}, reassembly=True).outcome == RX_MALFORMED


def test_late_shift_keeps_low_bits():
    # mantissa -1 (0x1FF) shifted by 15 is 0xFFFF8000, whose bits 15:0 are -32768; 0x0FF << 9 is 0x1FE00
    word = (0x1FF << 9 | 0x0FF) << (9 * 22)
    data = bytes([15]) + word.to_bytes(27, "big")
    samples, _ = unpack_samples(PACK_BFP9, data, 12)
    assert samples[0] == (-32768, _s16((0xFF << 15) & 0xFFFF))
    data = bytes([9]) + word.to_bytes(27, "big")
    assert unpack_samples(PACK_BFP9, data, 12)[0][0] == (-512, _s16((0xFF << 9) & 0xFFFF))


def _s16(value):
    return value - 0x10000 if value & 0x8000 else value


@pytest.mark.parametrize("packing,count,cuts", [
    (PACK_16, 30, [1, 2, 3]),
    (PACK_16, 30, [6, 50, 51]),
    (PACK_BFP9, 24, [14, 28, 29]),
    (PACK_BFP12, 36, [1, 37, 60, 100]),
])
def test_reassembled_equals_whole(packing, count, cuts):
    cfg = StreamConfig(**{**CFG.__dict__, "packing": packing})
    model = reasm_model(cfg)
    message = iq_message(5, 2, 1200, count, packing)
    arrivals = [30000 + 100 * k for k in range(len(cuts) + 1)]
    send_fragments(model, message, cuts, arrivals)
    model.run(until=1000 + 5 * P)
    joined = model.reassembled(0)
    assert len(joined) == 1
    assert joined[0].samples == decoded(message)
    assert (joined[0].frame, joined[0].index, joined[0].count, joined[0].arrival) == (2, 1200, count, arrivals[-1])
    assert model.classes(0) == [(arrivals[-1], CLASS_ON_TIME, 5)]
    assert model.reassembly_counters(0) == [1, 0, 0]
    assert model.port_counters(0)[0] == len(cuts) + 1
    assert model.streams[0].released[0][1].samples == decoded(message)
    assert not model.warnings


def test_one_byte_fragments():
    model = reasm_model()
    message = iq_message(6, 2, 0, 8)
    parts = send_fragments(model, message, range(1, 32), [30000 + 10 * k for k in range(32)])
    assert len(parts) == 32
    model.run(until=1000 + 5 * P)
    assert [j.samples for j in model.reassembled(0)] == [decoded(message)]


def test_reversed_interleaved_and_both_ports():
    model = reasm_model()
    model.set_eaxc(1, 3, 0x100, 0)
    first = iq_message(1, 2, 0, 40)
    second = iq_message(2, 2, 40, 40)
    send_fragments(model, first, [50, 100], [30300, 30200, 30100], order=[2, 1, 0])
    send_fragments(model, second, [70], [30150, 30250], ports=[1, 0])
    send(model, 3, 2, 80, 40, arrival=30180, port=1)
    model.run(until=1000 + 5 * P)
    joined = {j.seq: j for j in model.reassembled(0)}
    assert joined[1].samples == decoded(first) and joined[1].arrival == 30300 and joined[1].port == 0
    assert joined[2].samples == decoded(second) and joined[2].arrival == 30250 and joined[2].port == 0
    assert [(a, k, s) for a, k, s in model.classes(0)] == [(30180, CLASS_ON_TIME, 3), (30250, CLASS_ON_TIME, 2),
                                                           (30300, CLASS_ON_TIME, 1)]
    assert model.reassembly_counters(0) == [2, 0, 0]
    assert model.port_counters(0)[0] == 4 and model.port_counters(1)[0] == 2


def test_order_across_ports():
    # fragments 1 and 2 of a message whose fragment 0 is held: either order completes it
    model = reasm_model()
    model.set_eaxc(1, 3, 0x100, 0)
    message = iq_message(1, 2, 0, 40)
    send_fragments(model, message, [50, 100], [29000, 30000, 30003], ports=[0, 0, 1])
    model.run(until=1000 + 5 * P)
    assert not model.warnings and outcomes(model) == [(REASSEMBLED, "", 1)]

    # with fragment 1 carrying E as well, one order completes the entry and the other finds it malformed
    model = reasm_model()
    model.set_eaxc(1, 3, 0x100, 0)
    body = message.sample_bytes()
    model.add_frame(0, ether(fragment_bytes(message, 0, False, body[:50])), False, 29000)
    model.add_frame(0, ether(fragment_bytes(message, 2, True, body[100:])), False, 30000)
    model.add_frame(1, ether(fragment_bytes(message, 1, True, body[50:100])), False, 30002)
    model.run(until=1000 + 5 * P)
    assert any("orders" in w for w in model.warnings)


def test_duplicate_and_lost_fragments():
    model = reasm_model()
    model.set_reassembly_timeout(5000, 60)
    dup = iq_message(1, 2, 0, 40)
    send_fragments(model, dup, [50, 100], [30000, 30100, 30300])
    model.add_frame(0, ether(dup.fragments([50, 100])[1]), False, 30200)
    lost_head = iq_message(2, 2, 40, 40)
    parts = lost_head.fragments([50])
    model.add_frame(0, ether(parts[1]), False, 30400)
    lost_middle = iq_message(3, 2, 80, 40)
    parts = lost_middle.fragments([50, 100])
    model.add_frame(0, ether(parts[0]), False, 30500)
    model.add_frame(0, ether(parts[2]), False, 30600)
    model.run(until=1000 + 5 * P)
    assert outcomes(model) == [(FRAGMENT_DROPPED, DUPLICATE, 1), (REASSEMBLED, "", 1), (ENTRY_DROPPED, TIMEOUT, 2),
                               (ENTRY_DROPPED, TIMEOUT, 3)]
    drops = model.reassembly_events(0)[2:]
    assert [(e.earliest, e.latest, e.fragments) for e in drops] == [(35401, 35465, 1), (35501, 35565, 2)]
    assert model.reassembly_counters(0, t=35400) == [1, 1, 0]
    assert model.reassembly_counters(0, t=35600) == [1, 1, 2]
    assert model.reassembly_irq(t=35300) == (0, 0)
    assert model.reassembly_irq(t=35402)[1] and not model.reassembly_irq(t=35402)[0]
    assert model.reassembly_irq(t=36000) == (1 << 9, 1 << 9)
    assert [s for _, _, s in model.classes(0)] == [1]


def test_timeout_register_and_near_expiry_warning():
    model = reasm_model()
    model.set_reassembly_timeout(2000, 60)
    message = iq_message(1, 2, 0, 40)
    send_fragments(model, message, [50], [30000, 32030])
    model.run(until=1000 + 5 * P)
    assert any("times out" in w for w in model.warnings)
    model = reasm_model()
    message = iq_message(1, 2, 0, 40)
    send_fragments(model, message, [50], [30000, 30000 + 49152])
    model.run(until=1000 + 5 * P)
    assert outcomes(model) == [(REASSEMBLED, "", 1)]


@pytest.mark.parametrize("order,subseqs,last", [
    ("second E", [(0, False), (2, True), (1, True)], None),
    ("second E above", [(1, False), (2, True), (4, True)], None),
    ("E below held", [(0, False), (3, False), (2, True)], None),
    ("above last", [(2, True), (0, False), (3, False)], None),
])
def test_malformed_entries(order, subseqs, last):
    model = reasm_model()
    message = iq_message(1, 2, 0, 40)
    body = message.sample_bytes()
    for n, (k, e) in enumerate(subseqs):
        model.add_frame(0, ether(fragment_bytes(message, k, e, body[10 * k:10 * k + 10])), False, 30000 + 100 * n)
    model.run(until=1000 + 5 * P)
    assert outcomes(model) == [(ENTRY_DROPPED, MALFORMED, 1)]
    assert model.reassembly_events()[0].fragments == 3
    assert model.classes(0) == []


def test_length_mismatch():
    model = reasm_model()
    message = iq_message(1, 2, 0, 40)
    body = message.sample_bytes()
    model.add_frame(0, ether(fragment_bytes(message, 0, False, body[:100])), False, 30000)
    model.add_frame(0, ether(fragment_bytes(message, 1, True, body[100:-1])), False, 30100)
    model.run(until=1000 + 5 * P)
    assert outcomes(model) == [(ENTRY_DROPPED, LENGTH, 1)]
    assert model.reassembly_counters(0) == [0, 0, 1]


def test_unfragmented_passes_and_moves_newest():
    model = reasm_model()
    held = iq_message(10, 2, 0, 40)
    model.add_frame(0, ether(held.fragments([50])[0]), False, 30000)
    send(model, 10, 2, 40, 40, arrival=30100)
    send(model, 73, 2, 80, 20, arrival=30200)
    send(model, 74, 2, 100, 20, arrival=30300)
    model.add_frame(0, ether(held.fragments([50])[1]), False, 30400)
    model.run(until=1000 + 5 * P)
    # 73 lies 63 ahead of 10 and keeps the entry, 74 puts it 64 behind, and its tail is then stale
    assert outcomes(model) == [(ENTRY_DROPPED, BEHIND, 10), (FRAGMENT_DROPPED, STALE, 10)]
    assert model.reassembly_events()[0].earliest == 30300
    # the window still judges 73 and 74 by its own head
    assert [k for _, k, s in model.classes(0)] == [CLASS_ON_TIME, CLASS_OUTSIDE, CLASS_OUTSIDE]


@pytest.mark.parametrize("distance,dropped", [(63, False), (64, True), (128, True), (129, False)])
def test_stale_fragments(distance, dropped):
    model = reasm_model()
    send(model, 200, 2, 0, 20, arrival=30000)
    seq = (200 - distance) & 0xFF
    message = iq_message(seq, 2, 100, 20)
    model.add_frame(0, ether(message.fragments([40])[0]), False, 30100)
    model.run(until=1000 + 5 * P)
    if dropped:
        assert outcomes(model) == [(FRAGMENT_DROPPED, STALE, seq)]
    else:
        assert outcomes(model) == [(ENTRY_DROPPED, TIMEOUT, seq)]


def test_table_full_evicts_earliest():
    model = reasm_model()
    for n in range(17):
        message = iq_message(n, 2, 20 * n, 20)
        model.add_frame(0, ether(message.fragments([40])[0]), False, 30000 + 200 * n)
    message = iq_message(0, 2, 0, 20)
    model.add_frame(0, ether(message.fragments([40])[1]), False, 34000)
    message = iq_message(1, 2, 20, 20)
    model.add_frame(0, ether(message.fragments([40])[1]), False, 34200)
    model.run(until=1000 + 5 * P)
    events = outcomes(model)
    # seq 0 goes for seq 16; its tail then creates an entry and evicts seq 1; seq 1's tail evicts seq 2
    assert events[:3] == [(ENTRY_DROPPED, TABLE_FULL, 0), (ENTRY_DROPPED, TABLE_FULL, 1),
                          (ENTRY_DROPPED, TABLE_FULL, 2)]
    assert REASSEMBLED not in [kind for kind, _, _ in events]
    assert not any("being freed" in w for w in model.warnings)


def test_table_full_right_after_drops_warns():
    model = reasm_model()
    for n in range(16):
        message = iq_message(n, 2, 20 * n, 20)
        model.add_frame(0, ether(message.fragments([40])[0]), False, 30000 + 10 * n)
    # seq 100 leaves all 16 behind, and 17 new messages follow while their places are freeing
    send(model, 100, 2, 600, 20, arrival=31000)
    for n in range(17):
        model.add_frame(0, ether(iq_message(101 + n, 3, 20 * n, 20).fragments([40])[0]), False, 31001 + n)
    model.run(until=1000 + 5 * P)
    assert [w for w in model.warnings if "freeing" in w] and all("seq 117" in w for w in model.warnings
                                                                 if "freeing" in w)


def test_full_table_evicts_beside_stale_drops():
    # seq 70 leaves seq 0 to 6 behind; they go as behind the newest and seq 7 still goes for the new entry
    model = reasm_model()
    for n in range(16):
        message = iq_message(n, 2, 20 * n, 20)
        model.add_frame(0, ether(message.fragments([40])[0]), False, 30000 + 100 * n)
    model.add_frame(0, ether(iq_message(70, 3, 0, 20).fragments([40])[0]), False, 32000)
    model.run(until=30000 + 40000)
    dropped = [(e.reason, e.seq) for e in model.reassembly_events() if e.earliest == 32000]
    assert dropped == [(BEHIND, n) for n in range(7)] + [(TABLE_FULL, 7)]
    assert not model.warnings


def test_not_full_after_a_completion():
    # a completion frees a place at once, so the next new message evicts nothing
    model = reasm_model()
    for n in range(16):
        message = iq_message(n, 2, 20 * n, 20)
        model.add_frame(0, ether(message.fragments([40])[0]), False, 30000 + 100 * n)
    model.add_frame(0, ether(iq_message(15, 2, 300, 20).fragments([40])[1]), False, 32000)
    model.add_frame(0, ether(iq_message(16, 2, 320, 20).fragments([40])[0]), False, 32010)
    model.run(until=30000 + 40000)
    assert [e.reason for e in model.reassembly_events() if e.earliest < 40000] == [""]
    assert not model.warnings


def test_stop_and_not_running():
    model = reasm_model(enable=20000)
    early = iq_message(1, 2, 0, 40)
    model.add_frame(0, ether(early.fragments([50])[0]), False, 19000)
    held = iq_message(2, 2, 40, 40)
    model.add_frame(0, ether(held.fragments([50])[0]), False, 30000)
    other = iq_message(3, 2, 80, 40)
    model.add_frame(0, ether(other.fragments([50])[1]), False, 30100)
    model.stop(0, 31000)
    model.add_frame(0, ether(held.fragments([50])[1]), False, 31100)
    model.run(until=1000 + 5 * P)
    assert outcomes(model) == [(FRAGMENT_DROPPED, NOT_RUNNING, 1), (ENTRY_DROPPED, STOPPED, 2),
                               (ENTRY_DROPPED, STOPPED, 3), (FRAGMENT_DROPPED, NOT_RUNNING, 2)]
    stop_events = [e for e in model.reassembly_events() if e.reason == STOPPED]
    assert all(e.earliest == 31000 and e.latest > 31000 for e in stop_events)
    assert model.reassembler.newest == {}


def test_fragment_near_stop_warns():
    model = reasm_model()
    message = iq_message(1, 2, 0, 40)
    model.add_frame(0, ether(message.fragments([50])[0]), False, 30990)
    model.stop(0, 31000)
    model.run(until=1000 + 5 * P)
    assert any("before the stop" in w for w in model.warnings)


def test_reassembly_clear_counts_fragmented():
    model = reasm_model(reassembly_on=False)
    message = iq_message(1, 2, 0, 40)
    send_fragments(model, message, [50], [30000, 30100])
    model.run(until=1000 + 5 * P)
    assert model.port_counters(0)[4] == 2
    assert model.reassembly_events() == [] and model.classes(0) == []


def test_reassembly_bit_follows_writes():
    model = reasm_model()
    model.set_reassembly(False, 29000)
    message = iq_message(1, 2, 0, 40)
    send_fragments(model, message, [50], [28000, 30100])
    model.run(until=1000 + 5 * P)
    assert model.port_counters(0)[4] == 1 and model.port_counters(0)[0] == 1
    assert model.reassembly_at(29001) is False and model.reassembly_at(29000) is True


@pytest.mark.parametrize("packing,count,cuts,cell,word", [
    (PACK_16, 40, [70], 0, 0),
    (PACK_16, 40, [70], 1, 0),
    (PACK_BFP9, 36, [30], 0, 1),
    (PACK_BFP12, 36, [40, 80], 0, 1),
])
def test_double_error_in_fragment_cell(packing, count, cuts, cell, word):
    cfg = StreamConfig(**{**CFG.__dict__, "packing": packing})
    model = reasm_model(cfg)
    message = iq_message(4, 2, 0, count, packing)
    parts = message.fragments(cuts)
    arrivals = [30000 + 100 * k for k in range(len(parts))]
    target = 0 if cell == 1 else len(parts) - 1
    model.inject(0, arrivals[target] - 50, cell, word, 3, 70)
    for k, part in enumerate(parts):
        model.add_frame(0, ether(part), False, arrivals[k])
    model.run(until=1000 + 5 * P)
    outcome = model.inject_outcomes[0][1]
    assert outcome == "injected"
    read = model.reassembled(0)[0].ecc
    assert read.uncorrectable == 1 and read.corrected == 0
    assert read.events[0].word == word

    # independent count: message bytes that lie in the named word of the named cell of that fragment
    start = ([0] + list(cuts))[target]
    end = start + len(message.fragments(cuts)[target]) - (24 if target == 0 else 8)
    first = start + 64 * cell + 16 * word
    poisoned = set(range(first, min(first + 16, end)))
    whole = decoded(message)
    hits = [k for k, ((lo, hi), shift) in enumerate(ecc.sample_byte_spans(packing, count))
            if poisoned & set(range(lo, hi + 1)) or shift in poisoned]
    assert hits
    expected = [(0, 0) if k in hits else whole[k] for k in range(count)]
    assert read.samples == expected and read.zeroed_at == hits
    assert model.streams[0].released[0][1].samples == expected


def test_double_error_past_a_short_tail():
    # the tail fragment holds 31 bytes, so word 2 of its cell holds no sample byte: counted, nothing zeroed
    cfg = StreamConfig(**{**CFG.__dict__, "packing": PACK_BFP12})
    model = reasm_model(cfg)
    message = iq_message(4, 2, 0, 36, PACK_BFP12)
    parts = message.fragments([40, 80])
    model.inject(0, 30150, 0, 2, 3, 70)
    for k, part in enumerate(parts):
        model.add_frame(0, ether(part), False, 30000 + 100 * k)
    model.run(until=1000 + 5 * P)
    read = model.reassembled(0)[0].ecc
    assert read.uncorrectable == 1 and read.zeroed == 0 and read.samples == decoded(message)
    assert read.events[0].cell == 2


def test_fragment_moves_newest():
    model = reasm_model()
    held = iq_message(10, 2, 0, 40)
    model.add_frame(0, ether(held.fragments([50])[0]), False, 30000)
    ahead = iq_message(74, 2, 40, 40)
    model.add_frame(0, ether(ahead.fragments([50])[0]), False, 30100)
    model.run(until=1000 + 5 * P)
    assert [(e.kind, e.reason, e.seq, e.earliest) for e in model.reassembly_events()] == [
        (ENTRY_DROPPED, BEHIND, 10, 30100), (ENTRY_DROPPED, TIMEOUT, 74, 30100 + 49153)]


def test_lost_fragment_zero_fills_its_message():
    model = reasm_model()
    model.set_reassembly_timeout(3000, 60)
    whole = iq_message(1, 2, 0, 100)
    send_fragments(model, whole, [150], [30000, 30100])
    lost = iq_message(2, 2, 100, 100)
    model.add_frame(0, ether(lost.fragments([150])[1]), False, 30200)
    model.run(until=1000 + 5 * P)
    state = model.streams[0]
    assert [m.seq for _, m in state.released] == [1]
    assert state.zero_runs[0][0] == 100
    # positions 100 to 199 of frame 2 are zero-filled once the gate of 199 has passed, and 200 is not yet
    gate_199 = air(2, 199) - CFG.late + GATE_GUARD
    assert model.stream_counters(0, t=gate_199)[7] == 100


# Short fragments

from short_fragments import (PlayedMessage, cell_period, cell_samples, played_messages,  # noqa: E402
                             short_fragment_faults, worst_run)


def test_cell_period():
    assert [cell_period(n) for n in (1, 4, 5, 8)] == [23, 23, 27.5, 44]


def test_cell_samples_follow_last_bytes():
    assert cell_samples(PACK_16, 8, [1] * 32) == [0, 0, 0, 1] * 8
    assert cell_samples(PACK_16, 240, [960]) == [16] * 15
    assert cell_samples(PACK_16, 40, [70, 90]) == [16, 1, 16, 7]
    # sample 0 of a BFP9 group ends in byte 3 and sample 1 in byte 5
    assert cell_samples(ecpri.PACK_BFP9, 12, [5, 23]) == [1, 11]
    assert cell_samples(ecpri.PACK_BFP12, 24, [37, 1, 36]) == [12, 0, 12]


def test_worst_run():
    assert worst_run([5, 5, 5], 4) == (0.0, None, None)
    assert worst_run([5, 0, 1, 9, 0], 4) == (7.0, 1, 2)


def played(stream, seq, index, count, pieces, packing=PACK_16):
    return PlayedMessage(stream, seq, 2, index, count, packing, pieces)


def test_rule_on_one_byte_fragments():
    # eight samples in 32 one-byte cells fall 29.7 short at 30.72 Msps, and two such messages in a row 59.4
    single = [played(0, 0, 0, 8, [1] * 32), played(0, 1, 8, 240, [960])]
    assert short_fragment_faults(single, {0: 16}, 3) == []
    faults = short_fragment_faults(single, {0: 4}, 3)
    assert len(faults) == 1 and "stream 0: 32 cells from seq 0 to seq 0 complete 8 samples" in faults[0]
    double = [played(0, 1, 8, 8, [1] * 32), played(0, 0, 0, 8, [1] * 32)]
    faults = short_fragment_faults(double, {0: 16}, 3)
    assert len(faults) == 1 and "64 cells from seq 0 to seq 1" in faults[0]
    assert short_fragment_faults(double, {0: 16, 1: 4}, 3) == short_fragment_faults(double, {0: 16}, 3)


# least average sample bytes per cell of a long message: (cps, streams running): 16-bit, BFP9, BFP12
LEAST_BYTES = {(4, 4): (19, 11, 15), (4, 8): (37, 22, 28), (8, 4): (10, 6, 8), (8, 8): (19, 11, 14),
               (16, 4): (5, 3, 4), (16, 8): (10, 6, 7)}


@pytest.mark.parametrize("cps,running", sorted(LEAST_BYTES))
def test_rule_matches_least_bytes_table(cps, running):
    # the shortfall of one byte less grows by at most 0.012 samples a cell, so the message is long
    cells = 20000
    for packing, least in zip((PACK_16, ecpri.PACK_BFP9, ecpri.PACK_BFP12), LEAST_BYTES[cps, running]):
        for size, meets in ((least, True), (least - 1, False)):
            unit = 4 if packing == PACK_16 else ecpri.group_bytes(packing)
            count = cells * size // unit * (1 if packing == PACK_16 else 12)
            length = ecpri.sample_bytes(packing, count)
            pieces = [size] * (length // size) + ([length % size] if length % size else [])
            faults = short_fragment_faults([played(3, 0, 0, count, pieces, packing)], {3: cps}, running)
            assert (faults == []) == meets, (packing, size, faults)


def test_played_messages_follow_the_table():
    rows = table((0, (True, 0x100, 4)))
    packing = {4: PACK_16}

    def arrivals(*frames):
        return [parse_frame(ether(data), False, rows, packing, reassembly=True) for data in frames]

    whole = iq_message(1, 2, 0, 16)
    split = iq_message(2, 2, 16, 16)
    parts = split.fragments([10, 20])
    body = split.sample_bytes()
    broken = iq_message(3, 2, 32, 16)
    second_e = [fragment_bytes(broken, 0, False, body[:10]), fragment_bytes(broken, 2, True, body[20:]),
                fragment_bytes(broken, 1, True, body[10:20])]
    short = iq_message(4, 2, 48, 16)
    lost = iq_message(5, 2, 64, 16).fragments([30])[1:]
    stranger = IqMessage(0x200, 6, 2, 80, 16, PACK_16, decoded(whole))
    frames = ([whole.ecpri_bytes(), parts[2], parts[0], parts[2], parts[1]] + second_e
              + short.fragments([30])[:1] + [fragment_bytes(short, 1, True, body[30:63])] + lost
              + [stranger.ecpri_bytes()])
    out = played_messages(arrivals(*frames))
    assert [(m.seq, m.index, m.count, m.pieces) for m in out] == [(1, 0, 16, [64]), (2, 16, 16, [10, 10, 44])]
