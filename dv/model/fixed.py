"""Fixed-point helpers shared by the bit-true models (vectorised over int64)."""
import numpy as np


def sat(v, width):
    """Clamp to the signed range of `width` bits."""
    lo, hi = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return np.clip(np.asarray(v, dtype=np.int64), lo, hi)


def rnd(v, shift):
    """Round half up by `shift` bits: (v + 2**(shift-1)) >> shift, arithmetic."""
    v = np.asarray(v, dtype=np.int64)
    if shift <= 0:
        return v << (-shift)
    return (v + (1 << (shift - 1))) >> shift


def rnd_sat(v, shift, width):
    return sat(rnd(v, shift), width)


def wrap(v, width):
    """Two's complement wrap to `width` bits, signed result."""
    v = np.asarray(v, dtype=np.int64) & ((1 << width) - 1)
    return np.where(v >= (1 << (width - 1)), v - (1 << width), v)


def wrap_u(v, width):
    """Unsigned wrap to `width` bits (binary angles)."""
    return np.asarray(v, dtype=np.int64) & ((1 << width) - 1)
