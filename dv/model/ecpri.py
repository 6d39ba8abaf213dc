# eCPRI IQ data messages: sample packing, frame building and the parser's verdict

import struct
from dataclasses import dataclass, field

ETHERTYPE_ECPRI = 0xAEFE
ETHERTYPE_VLAN = 0x8100
MAX_ETH_PAYLOAD = 1500
MIN_FRAME = 60
HEADER_BYTES = 24

PACK_16 = 0
PACK_BFP9 = 1
PACK_BFP12 = 2
MANTISSA_BITS = {PACK_BFP9: 9, PACK_BFP12: 12}
GROUP = 12

# Fragments
FRAGMENT_HEADER_BYTES = 8
MAX_SUBSEQ = 31
MAX_FRAGMENT_COUNT = 8191

RX_ACCEPTED = 0
RX_BAD_FCS = 1
RX_MALFORMED = 2
RX_UNKNOWN_EAXC = 3
RX_FRAGMENTED = 4
RX_NO_CELL = 5
RX_NOT_ECPRI = 6


def sample_bytes(packing, count):
    if packing == PACK_16:
        return 4 * count
    width = MANTISSA_BITS[packing]
    return (1 + 2 * GROUP * width // 8) * count // GROUP


def group_bytes(packing):
    return 1 + 2 * GROUP * MANTISSA_BITS[packing] // 8


def _signed(value, bits):
    return value - (1 << bits) if value & (1 << (bits - 1)) else value


# Sample packing

def pack_samples(packing, samples, shifts=None):
    """Pack (I, Q) pairs. For BFP the samples are mantissas and shifts gives one shift per group."""
    if packing == PACK_16:
        return b"".join(struct.pack(">hh", i, q) for i, q in samples)
    width = MANTISSA_BITS[packing]
    if len(samples) % GROUP:
        raise ValueError("BFP needs whole groups of 12 samples")
    groups = len(samples) // GROUP
    shifts = list(shifts) if shifts is not None else [0] * groups
    out = bytearray()
    mask = (1 << width) - 1
    for g in range(groups):
        out.append(shifts[g] & 0xFF)
        word = 0
        for i, q in samples[g * GROUP:(g + 1) * GROUP]:
            word = (word << width) | (i & mask)
            word = (word << width) | (q & mask)
        out += word.to_bytes(2 * GROUP * width // 8, "big")
    return bytes(out)


def compress_bfp(packing, samples):
    """Block-float compress 16-bit samples by truncation. Returns mantissas, shifts and the samples they decode to."""
    width = MANTISSA_BITS[packing]
    limit = 1 << (width - 1)
    mantissas, shifts, decoded = [], [], []
    for g in range(0, len(samples), GROUP):
        block = samples[g:g + GROUP]
        shift = 0
        while any(not (-limit <= (v >> shift) < limit) for pair in block for v in pair):
            shift += 1
        shifts.append(shift)
        for i, q in block:
            mi, mq = i >> shift, q >> shift
            mantissas.append((mi, mq))
            decoded.append((mi << shift, mq << shift))
    return mantissas, shifts, decoded


def unpack_samples(packing, data, count):
    """Decode sample bytes. Returns the samples and the largest shift seen (0 for 16-bit).

    A shift too large for the mantissa gives bits 15:0 of the shifted mantissa, which is what a group whose
    shift byte came in a later fragment plays."""
    if packing == PACK_16:
        return [struct.unpack_from(">hh", data, 4 * k) for k in range(count)], 0
    width = MANTISSA_BITS[packing]
    group_bytes = 1 + 2 * GROUP * width // 8
    samples, worst = [], 0
    for g in range(count // GROUP):
        chunk = data[g * group_bytes:(g + 1) * group_bytes]
        shift = chunk[0] & 0x0F
        worst = max(worst, shift)
        word = int.from_bytes(chunk[1:], "big")
        values = []
        for k in range(2 * GROUP):
            bits = (word >> ((2 * GROUP - 1 - k) * width)) & ((1 << width) - 1)
            values.append(_signed((_signed(bits, width) << shift) & 0xFFFF, 16))
        samples += list(zip(values[0::2], values[1::2]))
    return samples, worst


# Message fields

@dataclass
class IqMessage:
    pc_id: int
    seq: int
    frame: int
    index: int
    count: int
    packing: int
    samples: list = field(default_factory=list)
    shifts: list = None
    revision: int = 1
    c_bit: int = 0
    msg_type: int = 0
    e_bit: int = 1
    subseq: int = 0
    size: int = None
    reserved_bits: int = 0
    layout: int = None

    def sample_bytes(self):
        layout = self.packing if self.layout is None else self.layout
        return pack_samples(layout, self.samples, self.shifts)

    def ecpri_bytes(self):
        body = self.sample_bytes()
        size = 20 + len(body) if self.size is None else self.size
        head = struct.pack(">BBH", (self.revision << 4) | (self.reserved_bits << 1) | self.c_bit,
                           self.msg_type, size)
        head += struct.pack(">HBB", self.pc_id, self.seq & 0xFF, (self.e_bit << 7) | self.subseq)
        head += struct.pack(">HHIHB5s", self.frame & 0xFFFF, 0, self.index, self.count, self.packing,
                            bytes(5))
        return head + body

    def fragments(self, cuts):
        """eCPRI bytes of the message split after each sample byte offset in cuts (ascending, inside the body).

        Fragment 0 keeps the section header, every later one carries its sample bytes from offset 8 on, and
        the last has E = 1. Explicit size, E or subsequence fields of the message are not used."""
        body = self.sample_bytes()
        edges = [0] + list(cuts) + [len(body)]
        parts = [body[a:b] for a, b in zip(edges, edges[1:])]
        out = []
        for k, part in enumerate(parts):
            last = k == len(parts) - 1
            out.append(fragment_bytes(self, k, last, part))
        return out


def fragment_bytes(message, subseq, last, part, size=None):
    """eCPRI bytes of one fragment of `message` with sample bytes `part`. size overrides the payload size."""
    first = (message.revision << 4) | (message.reserved_bits << 1) | message.c_bit
    e_sub = (int(last) << 7) | subseq
    if subseq == 0:
        size = 20 + len(part) if size is None else size
        head = struct.pack(">BBHHBB", first, message.msg_type, size, message.pc_id, message.seq & 0xFF, e_sub)
        head += struct.pack(">HHIHB5s", message.frame & 0xFFFF, 0, message.index, message.count, message.packing,
                            bytes(5))
    else:
        size = 4 + len(part) if size is None else size
        head = struct.pack(">BBHHBB", first, message.msg_type, size, message.pc_id, message.seq & 0xFF, e_sub)
    return head + bytes(part)


# Parser

@dataclass
class ParsedFrame:
    outcome: int
    stream: int = None
    pc_id: int = None
    seq: int = None
    frame: int = None
    index: int = None
    count: int = None
    packing: int = None
    samples: list = None
    payload_bytes: int = 0
    body: bytes = None
    # fragments: E and subsequence, and frame, index, count and packing only for subsequence 0
    fragment: bool = False
    subseq: int = 0
    last: bool = False


def parse_frame(data, bad_fcs, eaxc_table, stream_packing, reassembly=False):
    """Verdict of one frame as the parser gives it.

    eaxc_table is the port's 16 entries as (valid, eaxc_id, stream); stream_packing maps stream to packing;
    reassembly is the REASSEMBLY bit. A fragment is checked by the fragment rules whatever the bit, and is
    accepted only with the bit set, with fragment set and body holding its own sample bytes.
    """
    data = bytes(data)
    if bad_fcs:
        return ParsedFrame(RX_BAD_FCS)
    if len(data) < 14:
        return ParsedFrame(RX_NOT_ECPRI)
    offset = 12
    if struct.unpack_from(">H", data, 12)[0] == ETHERTYPE_VLAN:
        if len(data) < 18:
            return ParsedFrame(RX_NOT_ECPRI)
        offset = 16
    if struct.unpack_from(">H", data, offset)[0] != ETHERTYPE_ECPRI:
        return ParsedFrame(RX_NOT_ECPRI)

    payload = data[offset + 2:]
    malformed = ParsedFrame(RX_MALFORMED, payload_bytes=len(payload))
    if len(payload) > MAX_ETH_PAYLOAD or len(payload) < FRAGMENT_HEADER_BYTES:
        return malformed
    first, msg_type, size, pc_id, seq, e_sub = struct.unpack_from(">BBHHBB", payload, 0)
    if first >> 4 != 1 or first & 1 or msg_type != 0:
        return malformed
    if e_sub != 0x80:
        return _parse_fragment(data, payload, eaxc_table, stream_packing, reassembly)
    if len(payload) < HEADER_BYTES:
        return malformed
    frame, _, index, count, packing = struct.unpack_from(">HHIHB", payload, 8)
    if index >> 24 or count == 0 or packing > PACK_BFP12:
        return malformed
    if packing != PACK_16 and count % GROUP:
        return malformed
    body_len = sample_bytes(packing, count)
    if size != 20 + body_len:
        return malformed
    if not _length_fits(data, payload, size):
        return malformed
    body = payload[HEADER_BYTES:HEADER_BYTES + body_len]
    samples, worst_shift = unpack_samples(packing, body, count)
    if packing != PACK_16 and worst_shift > 16 - MANTISSA_BITS[packing]:
        return malformed

    stream = _lookup(eaxc_table, pc_id)
    if stream is not None and stream_packing.get(stream) != packing:
        return malformed

    fields = dict(pc_id=pc_id, seq=seq, frame=frame, index=index, count=count, packing=packing,
                  payload_bytes=len(payload))
    if stream is None:
        return ParsedFrame(RX_UNKNOWN_EAXC, **fields)
    return ParsedFrame(RX_ACCEPTED, stream=stream, samples=samples, body=body, **fields)


def _length_fits(data, payload, size):
    """The payload size fits the frame, and anything after the message is padding of a 60-byte frame."""
    message_len = 4 + size
    if len(payload) < message_len:
        return False
    return len(payload) == message_len or len(data) == MIN_FRAME


def _lookup(eaxc_table, pc_id):
    for valid, eaxc_id, entry_stream in eaxc_table:
        if valid and eaxc_id == pc_id:
            return entry_stream
    return None


def _parse_fragment(data, payload, eaxc_table, stream_packing, reassembly):
    malformed = ParsedFrame(RX_MALFORMED, payload_bytes=len(payload))
    _, _, size, pc_id, seq, e_sub = struct.unpack_from(">BBHHBB", payload, 0)
    subseq, last = e_sub & 0x7F, bool(e_sub >> 7)
    if subseq > MAX_SUBSEQ:
        return malformed
    fields = dict(pc_id=pc_id, seq=seq, payload_bytes=len(payload), fragment=True, subseq=subseq, last=last)
    stream = _lookup(eaxc_table, pc_id)
    if subseq == 0:
        if len(payload) < HEADER_BYTES:
            return malformed
        frame, _, index, count, packing = struct.unpack_from(">HHIHB", payload, 8)
        if index >> 24 or count == 0 or count > MAX_FRAGMENT_COUNT or packing > PACK_BFP12:
            return malformed
        if packing != PACK_16 and count % GROUP:
            return malformed
        body_len = size - 20
        start = HEADER_BYTES
        fields.update(frame=frame, index=index, count=count, packing=packing)
    else:
        body_len = size - 4
        start = FRAGMENT_HEADER_BYTES
    if body_len < 1 or not _length_fits(data, payload, size):
        return malformed
    body = payload[start:start + body_len]
    if subseq == 0:
        if packing != PACK_16:
            width = MANTISSA_BITS[packing]
            shifts = body[::group_bytes(packing)]
            if any(shift & 0x0F > 16 - width for shift in shifts):
                return malformed
        if stream is not None and stream_packing.get(stream) != packing:
            return malformed

    if not reassembly:
        return ParsedFrame(RX_FRAGMENTED, body=body, **fields)
    if stream is None:
        return ParsedFrame(RX_UNKNOWN_EAXC, **fields)
    return ParsedFrame(RX_ACCEPTED, stream=stream, body=body, **fields)
