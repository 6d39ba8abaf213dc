"""Reference model of the MAC-port parser, written from the interface specification."""
from dataclasses import dataclass, field

BAD_FCS = 1
NOT_ECPRI = 6
MALFORMED = 2
FRAGMENTED = 4
UNKNOWN_EAXC = 3
NO_CELL = 5
ACCEPTED = 0

OUTCOME_NAMES = {
    ACCEPTED: "accepted",
    BAD_FCS: "bad FCS",
    MALFORMED: "malformed",
    UNKNOWN_EAXC: "unknown eAxC",
    FRAGMENTED: "fragmented",
    NO_CELL: "no cell",
    NOT_ECPRI: "not eCPRI",
}

ETHERTYPE_ECPRI = 0xAEFE
ETHERTYPE_VLAN = 0x8100
MTU = 1500
MIN_FRAME = 60
CELL_BYTES = 64
GROUP_BYTES = {1: 28, 2: 37}
SHIFT_MAX = {1: 7, 2: 4}


def sample_bytes(count, packing):
    """Sample bytes a message of count samples carries, None where the count does not fit."""
    if packing == 0:
        return 4 * count
    if packing in GROUP_BYTES and count % 12 == 0:
        return GROUP_BYTES[packing] * count // 12
    return None


@dataclass
class Prediction:
    outcome: int
    # Set when the header alone would let the payload be stored
    store: bool = False
    stream: int = 0
    seq: int = 0
    frame: int = 0
    index: int = 0
    count: int = 0
    packing: int = 0
    payload: bytes = b""
    reasons: list = field(default_factory=list)

    @property
    def cells(self):
        return (len(self.payload) + CELL_BYTES - 1) // CELL_BYTES


def lookup(table, pc_id):
    for valid, eaxc, stream in table:
        if valid and eaxc == pc_id:
            return stream
    return None


def predict(frame, bad_fcs, table, packings):
    """Outcome and descriptor of one frame, cells aside (the supply decides NO_CELL)."""
    length = len(frame)
    reasons = []

    if length < 14:
        ecpri_start = None
    else:
        ethertype = int.from_bytes(frame[12:14], "big")
        ecpri_start = 14
        if ethertype == ETHERTYPE_VLAN:
            if length < 18:
                ecpri_start = None
            else:
                ethertype = int.from_bytes(frame[16:18], "big")
                ecpri_start = 18
        if ethertype != ETHERTYPE_ECPRI:
            ecpri_start = None

    if bad_fcs:
        first = BAD_FCS
    elif ecpri_start is None:
        return Prediction(NOT_ECPRI)
    else:
        first = None
    if ecpri_start is None:
        return Prediction(first)

    start = ecpri_start
    header = frame[start:start + 24]
    if len(header) < 24:
        return Prediction(first if first is not None else MALFORMED, reasons=["header cut"])

    revision = header[0] >> 4
    concatenated = header[0] & 1
    message_type = header[1]
    payload_size = int.from_bytes(header[2:4], "big")
    pc_id = int.from_bytes(header[4:6], "big")
    seq = header[6]
    e_bit = header[7] >> 7
    subsequence = header[7] & 0x7F
    frame_number = int.from_bytes(header[8:10], "big")
    index = int.from_bytes(header[12:16], "big")
    count = int.from_bytes(header[16:18], "big")
    packing = header[18]
    stream = lookup(table, pc_id)

    if revision != 1:
        reasons.append("revision")
    if concatenated:
        reasons.append("C bit")
    if message_type != 0:
        reasons.append("message type")
    if index >> 24:
        reasons.append("sample index")
    if count == 0:
        reasons.append("count zero")
    if packing not in (0, 1, 2):
        reasons.append("packing code")
    elif stream is not None and packing != packings[stream]:
        reasons.append("packing differs")
    if packing in GROUP_BYTES and count % 12:
        reasons.append("count not a multiple of 12")
    size = sample_bytes(count, packing) if packing in (0, 1, 2) else None
    if size is None or payload_size != 20 + size:
        reasons.append("payload size")
    header_ok = not reasons

    message_end = start + 4 + payload_size
    if not (length == message_end or (length == MIN_FRAME and message_end < MIN_FRAME)):
        reasons.append("frame length")
    if length - start > MTU:
        reasons.append("MTU")
    data_start = start + 24
    if packing in GROUP_BYTES:
        for group in range(count // 12):
            offset = data_start + group * GROUP_BYTES[packing]
            if offset < length and (frame[offset] & 0xF) > SHIFT_MAX[packing]:
                reasons.append(f"shift of group {group}")
                break
    fragment = not (e_bit == 1 and subsequence == 0)

    prediction = Prediction(ACCEPTED, reasons=reasons)
    prediction.store = header_ok and not fragment and stream is not None
    if prediction.store:
        prediction.stream = stream
        prediction.seq = seq
        prediction.frame = frame_number
        prediction.index = index
        prediction.count = count
        prediction.packing = packing
        prediction.payload = bytes(frame[data_start:data_start + size])

    if first is not None:
        prediction.outcome = first
    elif reasons:
        prediction.outcome = MALFORMED
    elif fragment:
        prediction.outcome = FRAGMENTED
    elif stream is None:
        prediction.outcome = UNKNOWN_EAXC
    return prediction
