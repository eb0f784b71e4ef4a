"""Fixed-point helpers on integer numpy arrays.

Every function takes and returns int64 arrays (or Python ints for the scalar
helpers) and never goes through floating point, so the model is exact for
the word widths of the design.
"""

import numpy as np

ROUND_FLOOR = "floor"
ROUND_HALF_UP = "half_up"
ROUND_HALF_EVEN = "half_even"
ROUND_HALF_AWAY = "half_away"
ROUND_ZERO = "zero"


def as_int(x):
    return np.asarray(x, dtype=np.int64)


def wrap(x, bits):
    """Two's complement wrap to a signed word of `bits` bits."""
    x = as_int(x)
    mask = (1 << bits) - 1
    half = 1 << (bits - 1)
    return ((x + half) & mask) - half


def wrap_u(x, bits):
    return as_int(x) & ((1 << bits) - 1)


def sat(x, bits):
    """Saturate to a signed word of `bits` bits."""
    hi = (1 << (bits - 1)) - 1
    return np.clip(as_int(x), -hi - 1, hi)


def sat_sym(x, bits):
    """Saturate to the symmetric range, so the most negative code never occurs."""
    hi = (1 << (bits - 1)) - 1
    return np.clip(as_int(x), -hi, hi)


def sat_u(x, bits):
    return np.clip(as_int(x), 0, (1 << bits) - 1)


def shift_round(x, shift, mode=ROUND_HALF_UP):
    """Arithmetic right shift by `shift` bits with the given rounding.

    half_up adds half an LSB and floors (ties toward +inf), half_away rounds
    ties away from zero, half_even rounds ties to the even result, floor is a
    plain arithmetic shift and zero truncates toward zero.  A negative shift
    is a left shift.
    """
    x = as_int(x)
    if shift <= 0:
        return x << (-shift)
    if mode == ROUND_FLOOR:
        return x >> shift
    if mode == ROUND_HALF_UP:
        return (x + (1 << (shift - 1))) >> shift
    if mode == ROUND_ZERO:
        return np.where(x < 0, -((-x) >> shift), x >> shift)
    if mode == ROUND_HALF_AWAY:
        mag = (np.abs(x) + (1 << (shift - 1))) >> shift
        return np.where(x < 0, -mag, mag)
    if mode == ROUND_HALF_EVEN:
        q = x >> shift
        rem = x - (q << shift)
        half = 1 << (shift - 1)
        up = (rem > half) | ((rem == half) & ((q & 1) == 1))
        return q + up.astype(np.int64)
    raise ValueError(f"unknown rounding mode {mode}")


def field(value, lsb, width, signed=False):
    """Extract a register field as a Python int."""
    v = (int(value) >> lsb) & ((1 << width) - 1)
    if signed and v >= 1 << (width - 1):
        v -= 1 << width
    return v


def to_signed(value, bits):
    v = int(value) & ((1 << bits) - 1)
    return v - (1 << bits) if v >> (bits - 1) else v


def pack(values, width):
    """Pack integers, element 0 at the LSB, each `width` bits, into one int."""
    v = wrap_u(np.ravel(values), width).astype(np.uint64)
    if v.size == 0:
        return 0
    bits = ((v[:, None] >> np.arange(width, dtype=np.uint64)) & 1).astype(np.uint8)
    raw = np.packbits(bits.ravel(), bitorder="little").tobytes()
    return int.from_bytes(raw, "little")


def unpack(word, count, width, signed=True):
    """Split an int into `count` fields of `width` bits, element 0 at the LSB."""
    nbits = count * width
    raw = int(word).to_bytes((nbits + 7) // 8, "little")
    bits = np.unpackbits(np.frombuffer(raw, dtype=np.uint8), bitorder="little")[:nbits]
    weights = np.left_shift(np.int64(1), np.arange(width, dtype=np.int64))
    v = bits.reshape(count, width).astype(np.int64) @ weights
    if signed:
        v = wrap(v, width)
    return v


def pack_complex(z_re, z_im, width):
    """Pack a complex bus: element i real at [2iW +: W], imaginary at [(2i+1)W +: W]."""
    inter = np.empty(2 * len(z_re), dtype=np.int64)
    inter[0::2] = z_re
    inter[1::2] = z_im
    return pack(inter, width)


def unpack_complex(word, count, width):
    """Inverse of pack_complex; returns (real, imaginary) int arrays."""
    v = unpack(word, 2 * count, width)
    return v[0::2], v[1::2]
