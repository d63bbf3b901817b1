"""Packing of tn_pkg structs, given as (name, width) lists from the MSB down."""


def width(fields):
    return sum(w for _, w in fields)


def pack(fields, values):
    word = 0
    for name, w in fields:
        word = (word << w) | (values.get(name, 0) & ((1 << w) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, w in reversed(fields):
        values[name] = word & ((1 << w) - 1)
        word >>= w
    return values


def pack_lanes(fields, lanes):
    w = width(fields)
    return sum(pack(fields, lane) << (w * i) for i, lane in enumerate(lanes))


def unpack_lanes(fields, word, count):
    w = width(fields)
    return [unpack(fields, (word >> (w * i)) & ((1 << w) - 1)) for i in range(count)]
