"""Radix-2^2 IFFT with block floating point, bit for bit"""

import math

import numpy as np

LMAX = 11
QUARTER = 1 << (LMAX - 2)
OUT_W = 18
TWIDDLE_ROM = [min(32767, int(math.floor(32768 * math.cos(2 * math.pi * r / (1 << LMAX)) + 0.5)))
               for r in range(QUARTER)]


def halves(k, lmax=LMAX):
    return k % 2 == 1 or k >= lmax - 3


def shift_of(k, lmax=LMAX):
    return 1 if halves(k, lmax) else 0


def width_after(k, lmax=LMAX):
    return 16 + sum(1 for stage in range(k, lmax) if not halves(stage, lmax))


def first_shift(log2n, lmax=LMAX):
    """H_L: total shift of the stages, with the first-stage bit"""
    return sum(shift_of(k, lmax) for k in range(log2n)) + 1


def rnd(values, shift):
    """Divide by 2^shift, rounding to nearest with ties to even"""
    if shift == 0:
        return values
    return (values + (1 << (shift - 1)) - 1 + ((values >> shift) & 1)) >> shift


class Flag:
    def __init__(self):
        self.set = False


def sat(values, width, flag):
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    clipped = np.clip(values, low, high)
    if np.any(clipped != values):
        flag.set = True
    return clipped


def twiddle(angle):
    """(c, s) of a LMAX-bit angle index, arrays allowed"""
    angle = np.asarray(angle, dtype=np.int64) & ((1 << LMAX) - 1)
    quadrant = angle // QUARTER
    r = angle % QUARTER
    rom = np.array(TWIDDLE_ROM + [0], dtype=np.int64)
    t = rom[r]
    s_value = np.where(r > 0, rom[np.where(r > 0, QUARTER - r, QUARTER)], 0)
    c = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [t, -s_value, -t], s_value)
    s = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [s_value, t, -s_value], -t)
    return c, s


def output_shift(peak, log2n, lmax=LMAX):
    """e for the block's input peak"""
    m = -40
    # smallest m with peak < 2^(16.5 + m), that is peak^2 < 2^(33 + 2m)
    while not (peak * peak < 2 ** (33 + 2 * m) if 33 + 2 * m >= 0 else peak == 0):
        m += 1
    return max(0, log2n + m - first_shift(log2n, lmax))


def bitrev(value, bits):
    out = 0
    for _ in range(bits):
        out = (out << 1) | (value & 1)
        value >>= 1
    return out


def transform(samples, log2n, peak=None):
    """IFFT of one block in subcarrier order

    samples are N (re, im) pairs, beat j carrying bin j - N/2. Returns the
    N output samples in natural time order, the block exponent and the
    overflow flag. peak defaults to the true input peak.
    """
    n = 1 << log2n
    assert len(samples) == n
    data = np.array(samples, dtype=np.int64).reshape(n, 2)
    re = data[:, 0].copy()
    im = data[:, 1].copy()
    if peak is None:
        peak = int(np.max(np.abs(data))) if n else 0
    flag = Flag()
    positions = np.arange(n, dtype=np.int64)

    for k in range(log2n - 1, -1, -1):
        span = 1 << k
        first = k == log2n - 1
        shift = shift_of(k) + (1 if first else 0)
        width = width_after(k)
        index_a = np.array([g + i for g in range(0, n, 2 * span) for i in range(span)], dtype=np.int64)
        index_b = index_a + span
        a_re, a_im = re[index_a], im[index_a]
        b_re, b_im = re[index_b], im[index_b]
        if k % 2 == 0 and k <= log2n - 2:
            rotate = ((index_a - (index_a % (2 * span))) >> (k + 1)) & 1
            rotate = rotate.astype(bool)
            b_re, b_im = np.where(rotate, -b_im, b_re), np.where(rotate, b_re, b_im)
        sum_re, sum_im = a_re + b_re, a_im + b_im
        if first:
            diff_re, diff_im = b_re - a_re, b_im - a_im
        else:
            diff_re, diff_im = a_re - b_re, a_im - b_im
        re[index_a] = sat(rnd(sum_re, shift), width, flag)
        im[index_a] = sat(rnd(sum_im, shift), width, flag)
        re[index_b] = sat(rnd(diff_re, shift), width, flag)
        im[index_b] = sat(rnd(diff_im, shift), width, flag)

        # twiddles after the even stages
        if k % 2 == 0 and k >= 2:
            low = positions % span
            bit_k = (positions >> k) & 1
            if first:
                angle = np.where(bit_k == 1, low << (LMAX - 1 - k), 0)
            else:
                bit_next = (positions >> (k + 1)) & 1
                angle = low * (2 * bit_k + bit_next) << (LMAX - 2 - k)
            # an angle of zero passes unchanged, since T[0] is limited to 32767
            c, s = twiddle(angle)
            rotate = angle != 0
            new_re = sat(rnd(c * re - s * im, 15)[rotate], width, flag)
            new_im = sat(rnd(s * re + c * im, 15)[rotate], width, flag)
            re = re.copy()
            im = im.copy()
            re[rotate] = new_re
            im[rotate] = new_im

    shift = output_shift(peak, log2n)
    bexp = first_shift(log2n) + shift
    out_re = sat(rnd(re, shift), OUT_W, flag)
    out_im = sat(rnd(im, shift), OUT_W, flag)

    # position p holds time index bitrev(p)
    natural = [None] * n
    for p in range(n):
        natural[bitrev(p, log2n)] = (int(out_re[p]), int(out_im[p]))
    return natural, bexp, flag.set
