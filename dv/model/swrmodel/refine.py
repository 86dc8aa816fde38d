"""Refinement: zoom of the best chain and the local multipath fit"""

import math
from dataclasses import dataclass, field

from . import ifft, ingest

FINE_POINTS = 128
PULSE_VALUES = 65
MAX_PATHS = 5
MAX_ROUNDS = 12
MAX_REFITS = 80
SETTLE = 16
NEW_MOVES = 4
ROUND_MOVES = 1
TABLE_WORDS = 32
CAL_RECIP = 343597  # round(2^24 x 1024 / 50000)
E_LIMIT = 131071


def clamp(value, low, high):
    return max(low, min(high, value))


def signed17(value):
    value &= (1 << 17) - 1
    return value - (1 << 17) if value >> 16 else value


def pulse_table(tone_map, tones=None):
    """P[0..64] of a tone map from its taken tones and integer window weights"""
    n = tone_map.n
    count = tone_map.tone_count if tones is None else tones
    taken = []
    r = 0
    for j, code in enumerate(tone_map.codes):
        if code in (ingest.CODE_TAKE, ingest.CODE_NULL):
            if code == ingest.CODE_TAKE:
                taken.append((j - n // 2, ingest.window_weight(r, count, tone_map.taper)))
            r += 1

    def response(x):
        return sum(w * math.cos(2 * math.pi * k * x / n) for k, w in taken)

    peak = response(0.0)
    table = [int(math.floor(16384 * response(j / 8) / peak + 0.5)) for j in range(PULSE_VALUES - 1)]
    return table + [0]


def pulse_words(table):
    """32 window words: P[2k] in [15:0] and P[2k + 1] in [31:16]; P[64] is not stored"""
    return [(table[2 * k] & 0xFFFF) | ((table[2 * k + 1] & 0xFFFF) << 16)
            for k in range(TABLE_WORDS)]


@dataclass
class Path:
    tau: int
    a: tuple
    pw: int

    def coefficients(self):
        w = self.tau % 128
        v = tuple((component * w + 64) >> 7 for component in self.a)
        u = (self.a[0] - v[0], self.a[1] - v[1])
        return u, v


@dataclass
class Refined:
    valid: bool
    chain: int
    fp_pos: int
    flags: dict = field(default_factory=dict)
    base: int = 0
    xref: int = 0
    paths: list = field(default_factory=list)
    fine: list = field(default_factory=list, repr=False)


class Fit:
    """The fit engine over a 128-point fine response"""

    def __init__(self, fine, pulse):
        self.fine = fine
        self.pulse = list(pulse[:64]) + [0]  # P[64] is not stored
        self.paths = []
        self.coefficients = []
        self.refits = 0

    def _refresh(self):
        self.coefficients = [path.coefficients() for path in self.paths]

    def residual(self, f, exclude=None):
        acc_re = acc_im = 0
        for index, path in enumerate(self.paths):
            if index == exclude:
                continue
            u, v = self.coefficients[index]
            h = path.tau >> 7
            w = path.tau % 128
            if 128 * f < path.tau:
                i, c0, c1 = h - f, u, v
            elif w == 0:
                i, c0, c1 = f - h, u, v
            else:
                i, c0, c1 = f - h - 1, v, u
            if i < 64:
                p0, p1 = self.pulse[i], self.pulse[i + 1]
            else:
                p0, p1 = 0, 0
            acc_re += c0[0] * p0 + c1[0] * p1
            acc_im += c0[1] * p0 + c1[1] * p1
        e_re = clamp(self.fine[f][0] - ((acc_re + 8192) >> 14), -E_LIMIT, E_LIMIT)
        e_im = clamp(self.fine[f][1] - ((acc_im + 8192) >> 14), -E_LIMIT, E_LIMIT)
        return (e_re, e_im), e_re * e_re + e_im * e_im

    def local(self, start, exclude=None):
        fm = clamp(start, 1, FINE_POINTS - 2)
        moves = 0
        limit = NEW_MOVES if exclude is None else ROUND_MOVES
        while True:
            _, p_minus = self.residual(fm - 1, exclude)
            e0, p0 = self.residual(fm, exclude)
            _, p_plus = self.residual(fm + 1, exclude)
            if moves < limit and p_minus > p0 and fm > 1:
                fm -= 1
                moves += 1
                continue
            if moves < limit and p_plus > p0 and fm < FINE_POINTS - 2:
                fm += 1
                moves += 1
                continue
            break
        den = 2 * p0 - p_minus - p_plus
        num = p_plus - p_minus
        if den <= 0:
            q = 0
        else:
            sh = max(0, den.bit_length() - 24)
            q = min(64, ((abs(num) >> sh) << 6) // (den >> sh))
            if num < 0:
                q = -q
        return Path(128 * fm + q, e0, p0)

    def scan(self):
        """First scan point of largest residual power, no path left out"""
        best_f, best_power = None, -1
        for f in range(2, FINE_POINTS, 4):
            _, power = self.residual(f)
            if power > best_power:
                best_f, best_power = f, power
        return best_f

    def extract(self):
        for _ in range(MAX_PATHS):
            found = self.local(self.scan())
            if self.paths and (found.pw << 10) < max(p.pw for p in self.paths):
                break
            self.paths.append(found)
            self._refresh()
            spent = False
            for _ in range(MAX_ROUNDS):
                moved = False
                for k in range(len(self.paths)):
                    if self.refits == MAX_REFITS:
                        spent = True
                        break
                    self.refits += 1
                    old = self.paths[k].tau
                    new = self.local((old + 64) >> 7, exclude=k)
                    self.paths[k] = new
                    self._refresh()
                    if abs(new.tau - old) >= SETTLE:
                        moved = True
                if spent or not moved:
                    break
            if spent:
                break
        return self.paths

    def first_path(self, path_thresh):
        pmax = max(p.pw for p in self.paths)
        first = None
        for path in self.paths:
            if (path.pw >> 3) >= (pmax >> 19) * path_thresh:
                if first is None or path.tau < first.tau:
                    first = path
        return first


def calibration_offset(diff, bw):
    """RX calibration difference in ps as 1/1024 sample of bandwidth code bw, exact"""
    return ((int(diff) * CAL_RECIP << int(bw)) + (1 << 23)) >> 24


def align(value, shift):
    if shift >= 0:
        return clamp(value << shift, -(1 << 17), (1 << 17) - 1)
    return value >> -shift


def zoom(best, log2n, base):
    """Fine response r[0..127] from the eight replay passes, and zoom flags"""
    n = 1 << log2n
    fine = [None] * FINE_POINTS
    reference = None
    sat = ovf = False
    for m in range(8):
        samples, peak, pass_sat = ingest.replay_pass(best, log2n, m)
        output, bexp, pass_ovf = ifft.transform(samples, log2n, peak)
        sat = sat or pass_sat
        ovf = ovf or pass_ovf
        if reference is None:
            reference = bexp
        shift = bexp - reference
        for index, (re, im) in enumerate(output):
            rel = (index - base) % n
            if m == 0 and rel <= 15:
                f = 8 * rel
            elif m > 0 and 1 <= rel <= 16:
                f = 8 * rel - m
            else:
                continue
            fine[f] = (align(re, shift), align(im, shift))
    return fine, sat, ovf


def refine(config, path, first, bw):
    """Result of the refinement for a measurement (config is a MeasConfig)"""
    flags = {}
    if not config.refine_enable:
        flags["fit_fallback"] = True
        return Refined(True, first.chain, first.peak_idx * 1024, flags)
    best = path.best
    b = best.chain
    c = first.chain
    log2n = config.tone_map.log2n
    diff = signed17(config.rx_cal[4 * b + bw] - config.rx_cal[4 * c + bw])
    offset = calibration_offset(diff, bw)
    xref = first.cross_idx * 1024 + offset
    base = (xref >> 10) - 4
    fine, sat, ovf = zoom(best, log2n, base)
    if sat:
        flags["sat"] = True
    if ovf:
        flags["ovf"] = True
    pulse = config.pulse if config.pulse is not None else pulse_table(config.tone_map)
    fit = Fit(fine, pulse)
    fit.extract()
    chosen = fit.first_path(config.path_thresh)
    position = base * 1024 + chosen.tau
    if abs(position - xref) > config.fit_tol * 128:
        flags["fit_reject"] = True
        return Refined(False, b, 0, flags, base, xref, fit.paths, fine)
    return Refined(True, b, position, flags, base, xref, fit.paths, fine)
