# Payload buffer protection: Hsiao SECDED code, cell reads and the zeroing rule

from dataclasses import dataclass, field

from ecpri import GROUP, MANTISSA_BITS, PACK_16, unpack_samples

CELL_BYTES = 64
WORD_BYTES = 16
CELL_WORDS = 4
DATA_BITS = 128
CHECK_BITS = 9
CODE_BITS = DATA_BITS + CHECK_BITS
MAX_INJECT_CELL = 23

NO_ERROR = "none"
CORRECTED = "corrected"
UNCORRECTABLE = "uncorrectable"

# Column of data bit i, eight to a row as in the specification's table
COLUMNS = [
    0x007, 0x00B, 0x013, 0x023, 0x043, 0x083, 0x103, 0x00D,
    0x015, 0x025, 0x045, 0x085, 0x105, 0x019, 0x029, 0x049,
    0x089, 0x109, 0x031, 0x051, 0x091, 0x111, 0x061, 0x0A1,
    0x121, 0x0C1, 0x141, 0x181, 0x00E, 0x016, 0x026, 0x046,
    0x086, 0x106, 0x01A, 0x02A, 0x04A, 0x08A, 0x10A, 0x032,
    0x052, 0x092, 0x112, 0x062, 0x0A2, 0x122, 0x0C2, 0x142,
    0x182, 0x01C, 0x02C, 0x04C, 0x08C, 0x10C, 0x034, 0x054,
    0x094, 0x114, 0x064, 0x0A4, 0x124, 0x0C4, 0x144, 0x184,
    0x038, 0x058, 0x098, 0x118, 0x068, 0x0A8, 0x128, 0x0C8,
    0x148, 0x188, 0x070, 0x0B0, 0x130, 0x0D0, 0x150, 0x190,
    0x0E0, 0x160, 0x1A0, 0x1C0, 0x01F, 0x1E1, 0x03E, 0x1C3,
    0x07C, 0x187, 0x0F8, 0x10F, 0x1F0, 0x02F, 0x1D1, 0x05E,
    0x1A3, 0x0BC, 0x147, 0x178, 0x08F, 0x0F1, 0x11E, 0x1E2,
    0x03D, 0x1C5, 0x07A, 0x18B, 0x0F4, 0x117, 0x1E8, 0x037,
    0x1C9, 0x06E, 0x193, 0x0DC, 0x127, 0x1B8, 0x04F, 0x0F2,
    0x11D, 0x1E4, 0x03B, 0x1C6, 0x079, 0x18D, 0x172, 0x097,
]
UNIT_COLUMNS = [1 << r for r in range(CHECK_BITS)]
# syndrome to the code bit it names
SINGLE = {column: bit for bit, column in enumerate(COLUMNS)}
SINGLE.update({column: DATA_BITS + r for r, column in enumerate(UNIT_COLUMNS)})


def check_bits(data):
    """Nine check bits of a 128-bit data word, column by column."""
    check = 0
    for bit in range(DATA_BITS):
        if data >> bit & 1:
            check ^= COLUMNS[bit]
    return check


def encode(data):
    return check_bits(data) << DATA_BITS | data


def syndrome(code):
    data = code & ((1 << DATA_BITS) - 1)
    return (code >> DATA_BITS) ^ check_bits(data)


def decode(code):
    """(data, outcome, syndrome) of one 137-bit code word as read from the buffer."""
    found = syndrome(code)
    if found == 0:
        return code & ((1 << DATA_BITS) - 1), NO_ERROR, 0
    if found in SINGLE:
        fixed = code ^ (1 << SINGLE[found])
        return fixed & ((1 << DATA_BITS) - 1), CORRECTED, found
    return code & ((1 << DATA_BITS) - 1), UNCORRECTABLE, found


def word_data(cell, word):
    """Data of word `word` of a 64-byte cell: bit 8b + i is bit i of cell byte 16w + b."""
    return int.from_bytes(bytes(cell[WORD_BYTES * word:WORD_BYTES * (word + 1)]), "little")


def word_bytes(data):
    return data.to_bytes(WORD_BYTES, "little")


def cells_of(payload):
    """Sample bytes split into cells. The tail of the last cell holds no sample byte and is taken as zero."""
    count = -(-len(payload) // CELL_BYTES)
    padded = bytes(payload) + bytes(count * CELL_BYTES - len(payload))
    return [padded[CELL_BYTES * c:CELL_BYTES * (c + 1)] for c in range(count)]


def sample_byte_spans(packing, count):
    """Cell bytes (first, last) that each sample's bits lie in, and for BFP the byte of its group's shift."""
    spans = []
    if packing == PACK_16:
        for k in range(count):
            spans.append(((4 * k, 4 * k + 3), None))
        return spans
    width = MANTISSA_BITS[packing]
    group_bytes = 1 + 2 * GROUP * width // 8
    for k in range(count):
        group, pair = divmod(k, GROUP)
        start = group * group_bytes
        first_bit = 8 + 2 * width * pair
        last_bit = first_bit + 2 * width - 1
        spans.append(((start + first_bit // 8, start + last_bit // 8), start))
    return spans


@dataclass
class Injection:
    """One armed flip: port, cell number within the frame, word and one or two bits of the code word."""
    port: int
    after: int
    cell: int
    word: int
    bit_a: int
    bit_b: int = None

    def register(self, arm=True):
        double = self.bit_b is not None
        return (int(arm) << 31 | self.port << 24 | self.cell << 19 | self.word << 17 | int(double) << 16
                | (self.bit_b or 0) << 8 | self.bit_a)

    def mask(self):
        bits = 1 << self.bit_a
        if self.bit_b is not None:
            bits |= 1 << self.bit_b
        return bits


@dataclass
class WordEvent:
    cell: int
    word: int
    outcome: str
    syndrome: int


@dataclass
class CellRead:
    """What playing out one message finds in the buffer."""
    samples: list
    events: list = field(default_factory=list)
    # sample numbers within the message that a poisoned byte zeroed
    zeroed_at: list = field(default_factory=list)

    @property
    def zeroed(self):
        return len(self.zeroed_at)

    @property
    def corrected(self):
        return sum(1 for e in self.events if e.outcome == CORRECTED)

    @property
    def uncorrectable(self):
        return sum(1 for e in self.events if e.outcome == UNCORRECTABLE)


def cell_count(payload_length):
    return -(-payload_length // CELL_BYTES)


def read_message(packing, count, payload, injection=None):
    """Stores the sample bytes with their check bits, applies the flip, and decodes every word on read.

    Returns the samples as they enter the stream's FIFO, with poisoned samples zeroed, and the word events.
    """
    cells = cells_of(payload)
    stored = []
    for number, cell in enumerate(cells):
        words = [encode(word_data(cell, w)) for w in range(CELL_WORDS)]
        if injection is not None and injection.cell == number:
            words[injection.word] ^= injection.mask()
        stored.append(words)

    read = bytearray()
    poisoned = set()
    events = []
    for number, words in enumerate(stored):
        for w, code in enumerate(words):
            data, outcome, found = decode(code)
            read += word_bytes(data)
            if outcome != NO_ERROR:
                events.append(WordEvent(number, w, outcome, found))
            if outcome == UNCORRECTABLE:
                base = CELL_BYTES * number + WORD_BYTES * w
                poisoned.update(range(base, base + WORD_BYTES))

    samples, _ = unpack_samples(packing, bytes(read[:len(payload)]), count)
    zeroed_at = []
    for k, ((first, last), shift) in enumerate(sample_byte_spans(packing, count)):
        hit = any(b in poisoned for b in range(first, last + 1)) or (shift is not None and shift in poisoned)
        if hit:
            samples[k] = (0, 0)
            zeroed_at.append(k)
    return CellRead(samples, events, zeroed_at)


def inject_refused(value, armed):
    """True when a write of `value` to ECC_INJECT must be refused, with ARM reading `armed` in its setup cycle."""
    if not value >> 31 & 1:
        return False
    bit_a = value & 0xFF
    bit_b = value >> 8 & 0xFF
    double = value >> 16 & 1
    cell = value >> 19 & 0x1F
    return (armed or bit_a >= CODE_BITS or cell > MAX_INJECT_CELL
            or (double and (bit_b >= CODE_BITS or bit_b == bit_a)))


def log_word(cell, word, found):
    """ECC_LOG as read with VALID set, for buffer cell number `cell`."""
    return 1 << 31 | (cell & 1) << 23 | (cell >> 1) << 11 | word << 9 | found


# Helpers for the unit benches

ROWS = [sum(1 << i for i, column in enumerate(COLUMNS) if column >> r & 1) for r in range(CHECK_BITS)]


def table_is_sound():
    """The properties the specification states for its table."""
    return (len(COLUMNS) == DATA_BITS and len(set(COLUMNS)) == DATA_BITS
            and all(bin(c).count("1") in (3, 5) for c in COLUMNS)
            and not set(UNIT_COLUMNS) & set(COLUMNS))


def encode_cell(data):
    """Four code words of a 512-bit cell, word w from data bit 128w up."""
    mask = (1 << DATA_BITS) - 1
    return [encode(data >> (DATA_BITS * w) & mask) for w in range(CELL_WORDS)]


def bit_syndrome(bit):
    """Syndrome of a flip of code word bit `bit`: a data column or a unit column."""
    return COLUMNS[bit] if bit < DATA_BITS else UNIT_COLUMNS[bit - DATA_BITS]


def flips_syndrome(bits):
    value = 0
    for bit in bits:
        value ^= bit_syndrome(bit)
    return value


def flip_mask(bit_a, bit_b=None):
    mask = 1 << bit_a if bit_a < CODE_BITS else 0
    if bit_b is not None and bit_b < CODE_BITS:
        mask |= 1 << bit_b
    return mask


def unknown_checks(unknown_data):
    """Check bits that depend on a data bit the simulator holds as unknown."""
    return sum(1 << r for r in range(CHECK_BITS) if ROWS[r] & unknown_data)
