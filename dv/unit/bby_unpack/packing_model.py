"""Sample packings of the message format, encoded and decoded from the byte layout,
and the samples that poisoned payload bytes zero."""

PACK_16BIT = 0
PACK_BFP9 = 1
PACK_BFP12 = 2

GROUP_SAMPLES = 12
MANTISSA_BITS = {PACK_BFP9: 9, PACK_BFP12: 12}
GROUP_BYTES = {PACK_BFP9: 28, PACK_BFP12: 37}


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def message_bytes(packing, count):
    if packing == PACK_16BIT:
        return 4 * count
    return GROUP_BYTES[packing] * count // GROUP_SAMPLES


def encode(rng, packing, count, max_shift=None):
    """Random message payload of count samples, as the bytes a sender puts on the wire. BFP
    shifts go up to max_shift, by default the largest the section header rules allow."""
    payload = bytearray()
    if packing == PACK_16BIT:
        for _ in range(count):
            for _ in range(2):
                value = rng.randrange(-32768, 32768) & 0xFFFF
                payload += bytes([value >> 8, value & 0xFF])
        return bytes(payload)
    width = MANTISSA_BITS[packing]
    for _ in range(count // GROUP_SAMPLES):
        shift = rng.randrange(0, (16 - width if max_shift is None else max_shift) + 1)
        payload.append(rng.randrange(16) << 4 | shift)
        bits = 0
        for _ in range(2 * GROUP_SAMPLES):
            bits = bits << width | rng.randrange(1 << width)
        total = 2 * GROUP_SAMPLES * width
        payload += bits.to_bytes(total // 8, "big")
    return bytes(payload)


def decode(packing, payload, count):
    """List of (I, Q) pairs read back from the payload."""
    samples = []
    if packing == PACK_16BIT:
        for k in range(count):
            i = to_signed(int.from_bytes(payload[4 * k:4 * k + 2], "big"), 16)
            q = to_signed(int.from_bytes(payload[4 * k + 2:4 * k + 4], "big"), 16)
            samples.append((i, q))
        return samples
    width = MANTISSA_BITS[packing]
    size = GROUP_BYTES[packing]
    for group in range(count // GROUP_SAMPLES):
        start = group * size
        shift = payload[start] & 0xF
        bits = int.from_bytes(payload[start + 1:start + size], "big")
        total = (size - 1) * 8
        values = []
        for m in range(2 * GROUP_SAMPLES):
            mantissa = to_signed(bits >> (total - width * (m + 1)), width)
            # Bits 15:0 of the shifted mantissa, which matters only for a shift
            # in a later fragment, where the parser does not check it
            values.append(to_signed(mantissa << shift, 16))
        samples += list(zip(values[0::2], values[1::2]))
    return samples


def sample_bytes(packing, count):
    """Payload bytes holding a bit of each sample (I and Q), and its shift byte for BFP."""
    spans = []
    if packing == PACK_16BIT:
        for k in range(count):
            spans.append((set(range(4 * k, 4 * k + 4)), None))
        return spans
    width = MANTISSA_BITS[packing]
    size = GROUP_BYTES[packing]
    for group in range(count // GROUP_SAMPLES):
        start = group * size
        for pair in range(GROUP_SAMPLES):
            first = 8 + 2 * width * pair
            last = first + 2 * width - 1
            spans.append((set(range(start + first // 8, start + last // 8 + 1)), start))
    return spans


def poisoned_samples(packing, count, poisoned):
    """Flags of the samples that a set of poisoned payload bytes zeroes."""
    flags = []
    for held, shift_byte in sample_bytes(packing, count):
        flags.append(bool(held & poisoned) or shift_byte in poisoned)
    return flags


def decode_poisoned(packing, payload, count, poisoned):
    """(I, Q) pairs as unpack sends them, with the flags of the zeroed ones."""
    flags = poisoned_samples(packing, count, poisoned)
    samples = [(0, 0) if flag else sample
               for sample, flag in zip(decode(packing, payload, count), flags)]
    return samples, flags
