"""Packed structs of bby_pkg as Python integers, most significant field first."""

BODY = [("frame", 16), ("index", 24), ("count", 13), ("packing", 2),
        ("chain_head", 13), ("chain_tail", 13), ("chain_length", 10)]
CHAIN = [("chain_head", 13), ("chain_tail", 13), ("chain_length", 10)]
INSERT_REQ = [("stream", 3), ("seq", 8)] + BODY
INSERT_RSP = [("stream", 3), ("verdict", 2)] + CHAIN
DECIDE_REQ = [("stream", 3), ("frame", 16), ("index", 24), ("ready_count", 24), ("stopping", 1)]
DECIDE_RSP = [("stream", 3), ("outcome", 2), ("zero_count", 24)] + BODY + [("empty", 1)]
MSG_DESC = [("stream", 3), ("seq", 8), ("arrival", 40)] + BODY

VERDICT_INSERTED, VERDICT_DUPLICATE, VERDICT_OUTSIDE = 0, 1, 2
DECIDE_NONE, DECIDE_RELEASE, DECIDE_ZERO, DECIDE_DISCARD = 0, 1, 2, 3
BODY_FIELDS = [name for name, _ in BODY]
CHAIN_FIELDS = [name for name, _ in CHAIN]


def pack(layout, fields):
    value = 0
    for name, width in layout:
        field = fields.get(name, 0)
        assert 0 <= field < (1 << width), f"{name}={field} does not fit {width} bits"
        value = (value << width) | field
    return value


def unpack(layout, value):
    fields = {}
    for name, width in reversed(layout):
        fields[name] = value & ((1 << width) - 1)
        value >>= width
    return fields


def width(layout):
    return sum(w for _, w in layout)
