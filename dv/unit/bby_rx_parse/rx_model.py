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
SECTION_HEADER = 24
LATER_HEADER = 8
MAX_SUBSEQ = 31
MAX_MSG_SAMPLES = 8191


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
    fragment: bool = False
    last: bool = True
    subseq: int = 0
    # Sample bytes of this frame, as the payload size gives them
    bytes: int = 0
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


def predict(frame, bad_fcs, table, packings, reassembly=False):
    """Outcome and descriptor of one frame, cells aside (the supply decides NO_CELL).

    A fragment is checked by the fragment rules whatever REASSEMBLY says, and the
    bit only decides between accepting it and dropping it as fragmented.
    """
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
    common = frame[start:start + LATER_HEADER]
    if len(common) < LATER_HEADER:
        return Prediction(first if first is not None else MALFORMED, reasons=["header cut"])
    revision = common[0] >> 4
    concatenated = common[0] & 1
    message_type = common[1]
    payload_size = int.from_bytes(common[2:4], "big")
    pc_id = int.from_bytes(common[4:6], "big")
    seq = common[6]
    e_bit = common[7] >> 7
    subsequence = common[7] & 0x7F
    fragment = not (e_bit == 1 and subsequence == 0)
    # A later fragment has no section header, and its samples follow SEQ_ID
    later = subsequence != 0
    header_length = LATER_HEADER if later else SECTION_HEADER
    header = frame[start:start + header_length]
    if len(header) < header_length:
        return Prediction(first if first is not None else MALFORMED, reasons=["header cut"])
    stream = lookup(table, pc_id)

    # Common header and IQ data fields
    if revision != 1:
        reasons.append("revision")
    if concatenated:
        reasons.append("C bit")
    if message_type != 0:
        reasons.append("message type")
    if subsequence > MAX_SUBSEQ:
        reasons.append("subsequence")
    if payload_size > MTU - 4:
        reasons.append("payload size over the MTU")

    # Section header
    frame_number = index = count = packing = 0
    if not later:
        frame_number = int.from_bytes(header[8:10], "big")
        index = int.from_bytes(header[12:16], "big")
        count = int.from_bytes(header[16:18], "big")
        packing = header[18]
        if index >> 24:
            reasons.append("sample index")
        if count == 0:
            reasons.append("count zero")
        if count > MAX_MSG_SAMPLES:
            reasons.append("count above 8,191")
        if packing not in (0, 1, 2):
            reasons.append("packing code")
        elif stream is not None and packing != packings[stream]:
            reasons.append("packing differs")
        if packing in GROUP_BYTES and count % 12:
            reasons.append("count not a multiple of 12")

    # Sample bytes
    size = payload_size - (header_length - 4)
    if not fragment:
        expected = sample_bytes(count, packing) if packing in (0, 1, 2) else None
        if expected is None or size != expected:
            reasons.append("payload size")
    elif size < 1:
        reasons.append("no sample byte")
    header_ok = not reasons

    message_end = start + 4 + payload_size
    if not (length == message_end or (length == MIN_FRAME and message_end < MIN_FRAME)):
        reasons.append("frame length")
    if length - start > MTU:
        reasons.append("MTU")
    data_start = start + header_length
    # Shift bytes are known only in a message or in fragment 0
    if not later and packing in GROUP_BYTES:
        group = 0
        while group * GROUP_BYTES[packing] < size:
            offset = data_start + group * GROUP_BYTES[packing]
            if offset < length and (frame[offset] & 0xF) > SHIFT_MAX[packing]:
                reasons.append(f"shift of group {group}")
                break
            group += 1

    prediction = Prediction(ACCEPTED, reasons=reasons)
    prediction.store = (header_ok and stream is not None and (reassembly or not fragment))
    if prediction.store:
        prediction.stream = stream
        prediction.seq = seq
        prediction.frame = frame_number
        prediction.index = index
        prediction.count = count
        prediction.packing = packing
        prediction.fragment = fragment
        prediction.last = bool(e_bit)
        prediction.subseq = subsequence
        prediction.bytes = size
        prediction.payload = bytes(frame[data_start:data_start + size])

    if first is not None:
        prediction.outcome = first
    elif reasons:
        prediction.outcome = MALFORMED
    elif fragment and not reassembly:
        prediction.outcome = FRAGMENTED
    elif stream is None:
        prediction.outcome = UNKNOWN_EAXC
    return prediction
