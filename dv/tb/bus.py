"""Packing of the design's buses: element i at bits [i*W +: W], real part upper."""
import numpy as np


def to_signed(v, width):
    v &= (1 << width) - 1
    return v - (1 << width) if v >> (width - 1) else v


def pack(values, width):
    """Pack a sequence of integers, element 0 in the least significant bits."""
    mask = (1 << width) - 1
    word = 0
    for i, v in enumerate(values):
        word |= (int(v) & mask) << (i * width)
    return word


def unpack(word, width, count, signed=True):
    word = int(word)
    mask = (1 << width) - 1
    out = [(word >> (i * width)) & mask for i in range(count)]
    if signed:
        out = [to_signed(v, width) for v in out]
    return np.array(out, dtype=np.int64)


def pack_cplx(re, im, width):
    """Pack complex samples as structs {re, im}, element 0 least significant."""
    mask = (1 << width) - 1
    word = 0
    for i, (r, q) in enumerate(zip(re, im)):
        elem = ((int(r) & mask) << width) | (int(q) & mask)
        word |= elem << (2 * i * width)
    return word


def unpack_cplx(word, width, count):
    """Return (re, im) int64 arrays of `count` complex struct elements."""
    flat = unpack(word, width, 2 * count, signed=True)
    return flat[1::2].copy(), flat[0::2].copy()


def handle_int(handle):
    """Integer value of a simulator handle; raises on X or Z."""
    return int(handle.value)
