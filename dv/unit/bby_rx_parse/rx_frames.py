"""eCPRI IQ data frames for the parser tests, built with scapy."""
import random
from dataclasses import dataclass, replace

from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

from rx_model import GROUP_BYTES, SHIFT_MAX, sample_bytes


@dataclass
class Message:
    vlan: bool = False
    pc_id: int = 0x0101
    seq: int = 0
    e_bit: int = 1
    subsequence: int = 0
    frame: int = 0
    index: int = 0
    count: int = 12
    packing: int = 0
    revision: int = 1
    concatenated: int = 0
    message_type: int = 0
    payload_size: int = None
    ethertype: int = 0xAEFE
    samples: bytes = None
    trailer: bytes = b""
    truncate: int = None
    pad: bool = True
    # A later fragment leaves the section header out and carries samples from offset 8
    section: bool = True


def random_samples(rng, count, packing, bad_group=None, shift=None):
    size = sample_bytes(count, packing)
    data = bytearray(rng.getrandbits(8) for _ in range(size))
    if packing in GROUP_BYTES:
        for group in range(count // 12):
            offset = group * GROUP_BYTES[packing]
            if group == bad_group:
                value = rng.randint(SHIFT_MAX[packing] + 1, 15) if shift is None else shift
            else:
                value = rng.randint(0, SHIFT_MAX[packing])
            data[offset] = (rng.getrandbits(4) << 4) | value
    return bytes(data)


def build(message, rng=None):
    rng = rng or random.Random(0)
    samples = message.samples
    if samples is None:
        samples = random_samples(rng, message.count, message.packing)
    payload_size = message.payload_size
    if payload_size is None:
        payload_size = (20 if message.section else 4) + len(samples)
    ecpri = bytes([
        (message.revision << 4) | message.concatenated,
        message.message_type,
        *payload_size.to_bytes(2, "big"),
        *message.pc_id.to_bytes(2, "big"),
        message.seq,
        (message.e_bit << 7) | message.subsequence,
    ])
    if message.section:
        ecpri += bytes([
            *message.frame.to_bytes(2, "big"),
            0, 0,
            *message.index.to_bytes(4, "big"),
            *message.count.to_bytes(2, "big"),
            message.packing,
            0, 0, 0, 0, 0,
        ])
    body = Raw(ecpri + samples + message.trailer)
    mac = dict(dst="02:00:00:00:00:01", src="02:00:00:00:00:02")
    if message.vlan:
        packet = Ether(**mac, type=0x8100) / Dot1Q(vlan=5, prio=3, type=message.ethertype) / body
    else:
        packet = Ether(**mac, type=message.ethertype) / body
    frame = bytes(packet)
    if message.pad and len(frame) < 60:
        frame += bytes(60 - len(frame))
    if message.truncate is not None:
        frame = frame[:message.truncate]
    return frame


def max_count(packing, vlan):
    """Largest sample count that keeps the Ethernet payload within 1,500 bytes."""
    room = 1500 - 24
    if packing == 0:
        return room // 4
    return (room // GROUP_BYTES[packing]) * 12


def random_message(rng, pc_id, packing, vlan=None, small=False):
    vlan = rng.random() < 0.5 if vlan is None else vlan
    if packing == 0:
        count = rng.randint(1, 5 if small else max_count(0, vlan))
    else:
        groups = rng.randint(1, 1 if small else max_count(packing, vlan) // 12)
        count = 12 * groups
    return Message(vlan=vlan, pc_id=pc_id, seq=rng.getrandbits(8), frame=rng.getrandbits(16),
                   index=rng.getrandbits(24), count=count, packing=packing)


def split(message, cuts, samples=None, rng=None):
    """Fragments of a message cut after each sample byte offset in cuts, in subsequence order.

    Fragment 0 keeps the section header; the others carry only the common header and
    SEQ_ID, and the last has E = 1.
    """
    rng = rng or random.Random(0)
    if samples is None:
        samples = random_samples(rng, message.count, message.packing)
    edges = [0] + sorted(cuts) + [len(samples)]
    fragments = []
    for subsequence, (begin, end) in enumerate(zip(edges, edges[1:])):
        fragments.append(replace(message, samples=samples[begin:end], subsequence=subsequence,
                                 e_bit=int(end == len(samples)), section=subsequence == 0,
                                 payload_size=None))
    return fragments


def later_fragment(rng, pc_id, size, subsequence=1, e_bit=1, vlan=False, **changes):
    """A later fragment of size random sample bytes."""
    message = Message(vlan=vlan, pc_id=pc_id, seq=rng.getrandbits(8), e_bit=e_bit,
                      subsequence=subsequence, section=False,
                      samples=bytes(rng.getrandbits(8) for _ in range(size)))
    for name, value in changes.items():
        setattr(message, name, value)
    return message


def first_fragment(rng, pc_id, packing, count, size, vlan=False, **changes):
    """Fragment 0 of a message of count samples, holding its first size sample bytes."""
    message = Message(vlan=vlan, pc_id=pc_id, seq=rng.getrandbits(8), e_bit=0,
                      frame=rng.getrandbits(16), index=rng.getrandbits(24), count=count,
                      packing=packing)
    if packing in GROUP_BYTES:
        groups = (size + GROUP_BYTES[packing] - 1) // GROUP_BYTES[packing]
        message.samples = random_samples(rng, 12 * groups, packing)[:size]
    else:
        message.samples = bytes(rng.getrandbits(8) for _ in range(size))
    for name, value in changes.items():
        setattr(message, name, value)
    return message
