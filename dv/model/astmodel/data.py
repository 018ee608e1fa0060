# ============================================================================
# data.py : backgrounds, bit classes and op data
# ============================================================================
import numpy as np

from .config import DATA_BITS
from .orders import ca_step
from .rom import CLASS_ALL, CLASS_EVEN, CLASS_ODD, CLASS_MASK

BG_SOLID = 0
BG_CHECKER = 1
BG_ROWSTRIPE = 2
BG_COLSTRIPE = 3
BG_RANDOM = 4
BG_LOOPVAR = 7

BIT_INDEX = np.arange(DATA_BITS, dtype=np.int64)


def int_to_bits(value, bits=DATA_BITS):
    return np.array([(value >> j) & 1 for j in range(bits)], dtype=np.uint8)


def bits_to_int(vector):
    value = 0
    for j in np.flatnonzero(vector):
        value |= 1 << int(j)
    return value


def class_a_bits(cls, mask_bits):
    if cls == CLASS_ALL:
        return np.ones(DATA_BITS, dtype=np.uint8)
    if cls == CLASS_EVEN:
        return (BIT_INDEX % 2 == 0).astype(np.uint8)
    if cls == CLASS_ODD:
        return (BIT_INDEX % 2 == 1).astype(np.uint8)
    if cls == CLASS_MASK:
        return mask_bits.astype(np.uint8)
    raise ValueError(f"bad class {cls}")


def random_bit(address, seed):
    state = (address ^ seed) & 0xFFFF
    stepped = ca_step(state, 16)
    rotated = ((state >> 5) | (state << 11)) & 0xFFFF
    return bin(stepped & rotated).count("1") & 1


def background(code, address, cmux, seed=1):
    column_bits = cmux.bit_length() - 1
    row = address >> column_bits
    column = address & (cmux - 1)
    physical = BIT_INDEX * cmux + column
    if code == BG_SOLID:
        return np.zeros(DATA_BITS, dtype=np.uint8)
    if code == BG_CHECKER:
        return ((row + physical) % 2).astype(np.uint8)
    if code == BG_ROWSTRIPE:
        return np.full(DATA_BITS, row % 2, dtype=np.uint8)
    if code == BG_COLSTRIPE:
        return (physical % 2).astype(np.uint8)
    if code == BG_RANDOM:
        return np.full(DATA_BITS, random_bit(address, seed), dtype=np.uint8)
    raise ValueError(f"background code {code} has no pattern")


def op_data(op, address, bg_code, invert, cmux, mask_bits, seed):
    """Data word of an op and its class A bits (the write enable)."""
    base = background(bg_code, address, cmux, seed)
    if invert:
        base = base ^ np.uint8(random_bit(address, seed))
    class_a = class_a_bits(op.cls, mask_bits)
    polarity = np.where(class_a == 1, op.pa, op.pb).astype(np.uint8)
    return base ^ polarity, class_a
