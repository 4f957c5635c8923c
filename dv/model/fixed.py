import numpy as np


# Every helper takes a Python int or a NumPy integer array, held as int64.
def _as_int(value):
    if isinstance(value, (int, np.integer)):
        return int(value)
    return np.asarray(value, dtype=np.int64)


def floor_shift(value, shift):
    """Arithmetic shift right without rounding (truncate toward -inf)."""
    value = _as_int(value)
    if shift <= 0:
        return value << (-shift)
    return value >> shift


def sat_limits(width, signed=True):
    if signed:
        return -(1 << (width - 1)), (1 << (width - 1)) - 1
    return 0, (1 << width) - 1


def saturate(value, width, signed=True):
    low, high = sat_limits(width, signed)
    value = _as_int(value)
    if isinstance(value, int):
        return min(max(value, low), high)
    return np.clip(value, low, high)


def is_saturated(value, width, signed=True):
    """True where ``value`` lies outside the range of ``width`` bits."""
    low, high = sat_limits(width, signed)
    value = _as_int(value)
    return (value < low) | (value > high)


def wrap(value, width, signed=True):
    """Keep the low ``width`` bits, as two's complement when signed."""
    value = _as_int(value)
    mask = (1 << width) - 1
    value = value & mask
    if signed:
        half = 1 << (width - 1)
        value = value - ((value & half) << 1)
    return value


def to_unsigned(value, width):
    return wrap(value, width, signed=False)


def to_signed(value, width):
    return wrap(value, width, signed=True)


def pack_lanes(values, width):
    """Pack per-lane values into one int, lane 0 in the least significant bits."""
    mask = (1 << width) - 1
    word = 0
    for lane, value in enumerate(np.asarray(values).tolist()):
        word |= (int(value) & mask) << (lane * width)
    return word


def unpack_lanes(word, lanes, width, signed=False):
    """Split a packed bus into an int64 array, lane 0 from the least significant bits."""
    word = int(word)
    mask = (1 << width) - 1
    raw = np.fromiter(((word >> (lane * width)) & mask for lane in range(lanes)),
                      dtype=np.int64, count=lanes)
    if signed:
        return wrap(raw, width, signed=True)
    return raw


def leading_one(value):
    """Index of the most significant set bit of a positive value (0 for 1)."""
    value = _as_int(value)
    if isinstance(value, int):
        return value.bit_length() - 1
    result = np.zeros(value.shape, dtype=np.int64)
    rest = value.copy()
    for bit in (32, 16, 8, 4, 2, 1):
        move = rest >= (np.int64(1) << bit)
        result = np.where(move, result + bit, result)
        rest = np.where(move, rest >> bit, rest)
    return result
