# Ethernet frames of eCPRI IQ data messages, built with scapy

from scapy.fields import BitField, ByteField, ShortField, IntField, StrFixedLenField
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Packet, Raw, bind_layers
from scapy.utils import PcapWriter

from ecpri import ETHERTYPE_ECPRI, IqMessage

SOURCE_MAC = "02:00:5e:10:00:01"
RADIO_MAC = "02:00:5e:10:00:02"


# Common header, PC_ID and SEQ_ID of every IQ data message and fragment
def _iq_fields(e, subseq):
    return [
        BitField("revision", 1, 4),
        BitField("reserved", 0, 3),
        BitField("c", 0, 1),
        ByteField("type", 0),
        ShortField("size", None),
        ShortField("pc_id", 0),
        ByteField("seq_id", 0),
        BitField("e", e, 1),
        BitField("subseq", subseq, 7),
    ]


class _SizedPacket(Packet):
    def post_build(self, pkt, pay):
        if self.size is None:
            size = len(pkt) - 4 + len(pay)
            pkt = pkt[:2] + size.to_bytes(2, "big") + pkt[4:]
        return pkt + pay


class EcpriIq(_SizedPacket):
    name = "eCPRI IQ data"
    fields_desc = _iq_fields(1, 0) + [
        ShortField("frame", 0),
        ShortField("reserved2", 0),
        IntField("index", 0),
        ShortField("count", 0),
        ByteField("packing", 0),
        StrFixedLenField("reserved3", b"\0" * 5, 5),
    ]


class EcpriFragment(_SizedPacket):
    """Common header and IQ data fields of a fragment after the first, which carries no section header."""
    name = "eCPRI IQ data fragment"
    fields_desc = _iq_fields(0, 1)


bind_layers(Ether, EcpriIq, type=ETHERTYPE_ECPRI)
bind_layers(Dot1Q, EcpriIq, type=ETHERTYPE_ECPRI)


def iq_packet(message: IqMessage, vlan=None, ethertype=ETHERTYPE_ECPRI, pad=True):
    """Scapy packet of one message. The frame is padded to 60 bytes, FCS excluded."""
    samples = message.sample_bytes()
    size = 20 + len(samples) if message.size is None else message.size
    header = EcpriIq(revision=message.revision, reserved=message.reserved_bits, c=message.c_bit,
                     type=message.msg_type, size=size, pc_id=message.pc_id,
                     seq_id=message.seq & 0xFF, e=message.e_bit, subseq=message.subseq,
                     frame=message.frame & 0xFFFF, index=message.index, count=message.count,
                     packing=message.packing)
    body = Raw(load=samples)
    if vlan is None:
        packet = Ether(dst=RADIO_MAC, src=SOURCE_MAC, type=ethertype) / header / body
    else:
        packet = Ether(dst=RADIO_MAC, src=SOURCE_MAC) / Dot1Q(vlan=vlan, type=ethertype) / header / body
    if pad and len(packet) < 60:
        packet = packet / Raw(load=bytes(60 - len(packet)))
    return packet


def _framed(header, vlan, pad):
    if vlan is None:
        packet = Ether(dst=RADIO_MAC, src=SOURCE_MAC, type=ETHERTYPE_ECPRI) / header
    else:
        packet = Ether(dst=RADIO_MAC, src=SOURCE_MAC) / Dot1Q(vlan=vlan, type=ETHERTYPE_ECPRI) / header
    if pad and len(packet) < 60:
        packet = packet / Raw(load=bytes(60 - len(packet)))
    return packet


def fragment_packet(message: IqMessage, subseq, last, part, vlan=None, size=None, pad=True):
    """Scapy packet of one fragment of `message` holding sample bytes `part`. size overrides the payload size."""
    if size is None:
        size = (20 if subseq == 0 else 4) + len(part)
    if subseq == 0:
        header = EcpriIq(revision=message.revision, reserved=message.reserved_bits, c=message.c_bit,
                         type=message.msg_type, size=size, pc_id=message.pc_id, seq_id=message.seq & 0xFF,
                         e=int(last), subseq=0, frame=message.frame & 0xFFFF, index=message.index,
                         count=message.count, packing=message.packing)
    else:
        header = EcpriFragment(revision=message.revision, reserved=message.reserved_bits, c=message.c_bit,
                               type=message.msg_type, size=size, pc_id=message.pc_id, seq_id=message.seq & 0xFF,
                               e=int(last), subseq=subseq)
    return _framed(header / Raw(load=bytes(part)), vlan, pad)


def fragment_packets(message: IqMessage, cuts, vlan=None):
    """Packets of `message` split after each sample byte offset in cuts, in subsequence order."""
    body = message.sample_bytes()
    edges = [0] + list(cuts) + [len(body)]
    parts = [body[a:b] for a, b in zip(edges, edges[1:])]
    return [fragment_packet(message, k, k == len(parts) - 1, part, vlan) for k, part in enumerate(parts)]


def other_packet(length=64, ethertype=0x0800, seed=0):
    payload = bytes((seed + k * 7) & 0xFF for k in range(max(0, length - 14)))
    return Ether(dst=RADIO_MAC, src=SOURCE_MAC, type=ethertype) / Raw(load=payload)


def write_pcap(path, packets):
    """Write packets or raw frame bytes as Ethernet records."""
    with PcapWriter(str(path), linktype=1, sync=False) as writer:
        for packet in packets:
            writer.write(bytes(packet))
