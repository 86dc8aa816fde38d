"""Integer helpers for the fixed-point model"""


def mask(bits):
    return (1 << bits) - 1


def wrap(value, bits):
    """Two's complement wrap to an unsigned field"""
    return int(value) & mask(bits)


def signed(value, bits):
    """Read an unsigned field as two's complement"""
    value = int(value) & mask(bits)
    return value - (1 << bits) if value >> (bits - 1) else value


def saturate(value, bits, is_signed=True):
    if is_signed:
        high = (1 << (bits - 1)) - 1
        low = -(1 << (bits - 1))
    else:
        high = mask(bits)
        low = 0
    return max(low, min(high, int(value)))


def overflows(value, bits, is_signed=True):
    return saturate(value, bits, is_signed) != int(value)


def shift_round(value, shift):
    """Arithmetic right shift, rounding half up (add half, then floor)"""
    if shift <= 0:
        return int(value) << -shift
    return (int(value) + (1 << (shift - 1))) >> shift


def shift_floor(value, shift):
    if shift <= 0:
        return int(value) << -shift
    return int(value) >> shift


def shift_round_even(value, shift):
    """Arithmetic right shift, rounding half to even"""
    if shift <= 0:
        return int(value) << -shift
    value = int(value)
    floor = value >> shift
    rest = value - (floor << shift)
    half = 1 << (shift - 1)
    if rest > half or (rest == half and floor & 1):
        floor += 1
    return floor


def clog2(value):
    return max(0, (int(value) - 1).bit_length())
