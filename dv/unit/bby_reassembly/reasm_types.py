"""Packed structs of the reassembly ports as Python integers, most significant field first."""

CHAIN = [("chain_head", 13), ("chain_tail", 13), ("chain_length", 10)]
BODY = [("frame", 16), ("index", 24), ("count", 13), ("packing", 2)] + CHAIN
MSG_DESC = [("stream", 3), ("seq", 8), ("arrival", 40)] + BODY
FRAG_DESC = [("fragment", 1), ("last", 1), ("subseq", 5), ("bytes", 11)] + MSG_DESC
LINK_WRITE = [("cell", 13), ("next", 13), ("bytes", 7)]

REASM_NONE, REASM_DONE, REASM_FRAGMENT_DROP, REASM_ENTRY_DROP = range(4)
EVENT_NAMES = {REASM_DONE: "done", REASM_FRAGMENT_DROP: "fragment drop", REASM_ENTRY_DROP: "entry drop"}


def pack(layout, fields):
    value = 0
    for name, size in layout:
        field = fields.get(name, 0)
        assert 0 <= field < (1 << size), f"{name}={field} does not fit {size} bits"
        value = (value << size) | field
    return value


def unpack(layout, value):
    fields = {}
    for name, size in reversed(layout):
        fields[name] = value & ((1 << size) - 1)
        value >>= size
    return fields


def width(layout):
    return sum(size for _, size in layout)
