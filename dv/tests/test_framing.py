import csv
import json
import random
import shutil
import struct
import subprocess
from pathlib import Path

import pytest

from ecpri import (PACK_16, MANTISSA_BITS, RX_ACCEPTED, RX_FRAGMENTED, IqMessage, parse_frame, sample_bytes,
                   unpack_samples)
from frames import fragment_packets, iq_packet, write_pcap

CASES = json.loads((Path(__file__).parent / "cases" / "framing.json").read_text())
FRAGMENT_CASES = json.loads((Path(__file__).parent / "cases" / "fragments.json").read_text())
FIELDS = ["eth.type", "vlan.id", "vlan.etype", "ecpri.revision", "ecpri.cbit", "ecpri.type", "ecpri.size",
          "ecpri.pcid", "ecpri.seqid", "ecpri.payload", "frame.len"]


def build_message(case):
    rng = random.Random(case["seed"])
    packing = case["packing"]
    count = case["count"]
    shifts = None
    if packing == PACK_16:
        samples = [(rng.randint(-32768, 32767), rng.randint(-32768, 32767)) for _ in range(count)]
    else:
        top = 1 << (MANTISSA_BITS[packing] - 1)
        samples = [(rng.randrange(-top, top), rng.randrange(-top, top)) for _ in range(count)]
        shifts = [rng.randint(0, 16 - MANTISSA_BITS[packing]) for _ in range(count // 12)]
    return IqMessage(case["pc_id"], case["seq"], case["frame"], case["index"], count, packing, samples, shifts,
                     e_bit=case.get("e", 1), subseq=case.get("subseq", 0))


def build(case):
    message = build_message(case)
    return message, iq_packet(message, vlan=case.get("vlan"))


def tshark_fields(pcap, count):
    tshark = shutil.which("tshark")
    assert tshark, "tshark is needed to check the framing"
    # the O-RAN dissector claims the IQ payload otherwise, and then PC_ID and SEQ_ID stay empty
    command = [tshark, "-r", str(pcap), "--disable-protocol", "oran_fh_cus", "-T", "fields", "-E", "separator=;",
               "-E", "occurrence=f"]
    for name in FIELDS:
        command += ["-e", name]
    result = subprocess.run(command, capture_output=True, text=True, check=True)
    rows = list(csv.reader(result.stdout.strip().splitlines(), delimiter=";"))
    assert len(rows) == count
    return [dict(zip(FIELDS, row)) for row in rows]


@pytest.fixture(scope="module")
def dissected(tmp_path_factory):
    built = [build(case) for case in CASES]
    pcap = tmp_path_factory.mktemp("framing") / "framing.pcap"
    write_pcap(pcap, [packet for _, packet in built])
    rows = tshark_fields(pcap, len(CASES))
    return [(case, message, packet, row) for case, (message, packet), row in zip(CASES, built, rows)]


@pytest.fixture(scope="module")
def fragments_dissected(tmp_path_factory):
    built = []
    for case in FRAGMENT_CASES:
        message = build_message(case)
        built.append((case, message, fragment_packets(message, case["cuts"], vlan=case.get("vlan"))))
    pcap = tmp_path_factory.mktemp("framing") / "fragments.pcap"
    write_pcap(pcap, [packet for _, _, packets in built for packet in packets])
    rows = tshark_fields(pcap, sum(len(packets) for _, _, packets in built))
    out = []
    for case, message, packets in built:
        out.append((case, message, packets, rows[:len(packets)]))
        rows = rows[len(packets):]
    return out


@pytest.mark.parametrize("number", range(len(CASES)), ids=[case["name"] for case in CASES])
def test_common_header(dissected, number):
    case, message, packet, fields = dissected[number]
    body_len = sample_bytes(case["packing"], case["count"])
    if case.get("vlan") is None:
        assert int(fields["eth.type"], 16) == 0xAEFE
    else:
        assert int(fields["eth.type"], 16) == 0x8100
        assert int(fields["vlan.id"]) == case["vlan"]
        assert int(fields["vlan.etype"], 16) == 0xAEFE
    assert int(fields["ecpri.revision"]) == 1
    assert fields["ecpri.cbit"] == "False"
    assert int(fields["ecpri.type"], 16) == 0
    assert int(fields["ecpri.size"]) == 20 + body_len
    assert int(fields["ecpri.pcid"], 16) == case["pc_id"]
    e_bit, subseq = case.get("e", 1), case.get("subseq", 0)
    assert int(fields["ecpri.seqid"], 16) == case["seq"] << 8 | e_bit << 7 | subseq
    header = 18 if case.get("vlan") is not None else 14
    assert int(fields["frame.len"]) == max(60, header + 24 + body_len)


@pytest.mark.parametrize("number", range(len(CASES)), ids=[case["name"] for case in CASES])
def test_section_header_and_samples(dissected, number):
    case, message, packet, fields = dissected[number]
    payload = bytes.fromhex(fields["ecpri.payload"].replace(":", ""))
    # tshark's payload starts at PC_ID, offset 4 of the message
    frame, _, index, count, packing = struct.unpack_from(">HHIHB", payload, 4)
    assert (frame, index, count, packing) == (case["frame"], case["index"], case["count"], case["packing"])
    body = payload[20:20 + sample_bytes(packing, count)]
    samples, _ = unpack_samples(packing, body, count)
    if packing == PACK_16:
        assert samples == message.samples
    else:
        assert samples == [(i << message.shifts[k // 12], q << message.shifts[k // 12])
                           for k, (i, q) in enumerate(message.samples)]


@pytest.mark.parametrize("number", range(len(CASES)), ids=[case["name"] for case in CASES])
def test_model_parser_agrees(dissected, number):
    case, message, packet, fields = dissected[number]
    table = [(True, case["pc_id"], 4)] + [(False, 0, 0)] * 15
    parsed = parse_frame(bytes(packet), False, table, {4: case["packing"]})
    expected = 0 if case.get("e", 1) == 1 and case.get("subseq", 0) == 0 else 4
    assert parsed.outcome == expected
    assert parsed.seq == case["seq"]
    # a fragment after the first has no section header
    if case.get("subseq", 0) == 0:
        assert (parsed.frame, parsed.index, parsed.count) == (case["frame"], case["index"], case["count"])


@pytest.mark.parametrize("number", range(len(FRAGMENT_CASES)), ids=[case["name"] for case in FRAGMENT_CASES])
def test_fragment_headers(fragments_dissected, number):
    case, message, packets, rows = fragments_dissected[number]
    body = message.sample_bytes()
    edges = [0] + case["cuts"] + [len(body)]
    assert len(rows) == len(edges) - 1
    for k, fields in enumerate(rows):
        last = int(k == len(rows) - 1)
        part = edges[k + 1] - edges[k]
        assert int(fields["ecpri.revision"]) == 1 and fields["ecpri.cbit"] == "False"
        assert int(fields["ecpri.type"], 16) == 0
        assert int(fields["ecpri.size"]) == (20 if k == 0 else 4) + part
        assert int(fields["ecpri.pcid"], 16) == case["pc_id"]
        assert int(fields["ecpri.seqid"], 16) == case["seq"] << 8 | last << 7 | k
        header = 18 if case.get("vlan") is not None else 14
        assert int(fields["frame.len"]) == max(60, header + (24 if k == 0 else 8) + part)


@pytest.mark.parametrize("number", range(len(FRAGMENT_CASES)), ids=[case["name"] for case in FRAGMENT_CASES])
def test_fragment_samples_join(fragments_dissected, number):
    case, message, packets, rows = fragments_dissected[number]
    joined = b""
    for k, fields in enumerate(rows):
        payload = bytes.fromhex(fields["ecpri.payload"].replace(":", ""))
        size = int(fields["ecpri.size"])
        # tshark's payload starts at PC_ID, offset 4 of the message
        if k == 0:
            frame, _, index, count, packing = struct.unpack_from(">HHIHB", payload, 4)
            assert (frame, index, count, packing) == (case["frame"], case["index"], case["count"], case["packing"])
            joined += payload[20:size]
        else:
            joined += payload[4:size]
    assert len(joined) == sample_bytes(case["packing"], case["count"])
    samples, _ = unpack_samples(case["packing"], joined, case["count"])
    if case["packing"] == PACK_16:
        assert samples == message.samples
    else:
        assert samples == [(i << message.shifts[k // 12], q << message.shifts[k // 12])
                           for k, (i, q) in enumerate(message.samples)]


@pytest.mark.parametrize("number", range(len(FRAGMENT_CASES)), ids=[case["name"] for case in FRAGMENT_CASES])
def test_model_parser_takes_fragments(fragments_dissected, number):
    case, message, packets, rows = fragments_dissected[number]
    table = [(True, case["pc_id"], 4)] + [(False, 0, 0)] * 15
    body = b""
    for k, packet in enumerate(packets):
        parsed = parse_frame(bytes(packet), False, table, {4: case["packing"]}, reassembly=True)
        assert (parsed.outcome, parsed.fragment, parsed.subseq, parsed.last) == (RX_ACCEPTED, True, k,
                                                                                 k == len(packets) - 1)
        assert (parsed.stream, parsed.seq) == (4, case["seq"])
        body += parsed.body
        assert parse_frame(bytes(packet), False, table, {4: case["packing"]}).outcome == RX_FRAGMENTED
    assert body == message.sample_bytes()
