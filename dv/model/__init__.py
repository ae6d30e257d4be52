"""Solingen-TDMR reference models"""

import numpy as np


def rnd(x, s):
    if s <= 0:
        return x
    return (x + (1 << (s - 1))) >> s


def sat(x, width):
    return np.clip(x, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def satl(x, width):
    return np.clip(x, -((1 << (width - 1)) - 1), (1 << (width - 1)) - 1)


def signed(x, width):
    """Read the low width bits of x as two's complement."""
    x = np.asarray(x, dtype=np.int64) & ((1 << width) - 1)
    return np.where(x >= (1 << (width - 1)), x - (1 << width), x)
