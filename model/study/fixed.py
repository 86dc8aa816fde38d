"""Fixed-point refinement fit, bit for bit as the specification gives it"""

FINE = 8
POINTS = 128
SPAN = POINTS // FINE
LEAD = 4
FRAC = 7  # tau fraction bits within one fine step
TABLE_LEN = 64
PULSE_ONE = 1 << 14
SAMPLE_MAX = (1 << 17) - 1
PATHS = 5
ROUNDS = 12
SETTLE = 16
HILL_MOVES = 8
SCAN_STRIDE = 4
SCAN_FIRST = 2
ORDER_SHIFT = 10
DIV_BITS = 24


def clamp(value, low, high):
    return max(low, min(high, value))


def pulse_entries(table):
    """Table words: entry j holds P[j] in [15:0] and P[j+1] in [31:16]"""
    words = []
    for j in range(TABLE_LEN):
        words.append((table[j] & 0xFFFF) | ((table[j + 1] & 0xFFFF) << 16))
    return words


def pulse_values(words):
    def signed16(value):
        return value - (1 << 16) if value & 0x8000 else value
    lows = [signed16(w & 0xFFFF) for w in words]
    highs = [signed16((w >> 16) & 0xFFFF) for w in words]
    return lows, highs


class Path:
    def __init__(self, tau, amp, power):
        self.tau = tau
        self.amp = amp
        self.power = power
        weight = tau & ((1 << FRAC) - 1)
        self.v = ((amp[0] * weight + 64) >> FRAC, (amp[1] * weight + 64) >> FRAC)
        self.u = (amp[0] - self.v[0], amp[1] - self.v[1])


class Fit:
    def __init__(self, fine, words):
        self.fine = fine
        self.lows, self.highs = pulse_values(words)
        self.paths = []
        self.ops = 0
        self.divides = 0
        self.evals = 0

    def evaluate(self, f, exclude):
        acc_re = acc_im = 0
        for index, path in enumerate(self.paths):
            if index == exclude:
                continue
            whole = path.tau >> FRAC
            weight = path.tau & ((1 << FRAC) - 1)
            if (f << FRAC) < path.tau:
                offset = whole - f
                first, second = path.u, path.v
            elif weight == 0:
                offset = f - whole
                first, second = path.u, path.v
            else:
                offset = f - whole - 1
                first, second = path.v, path.u
            if offset < TABLE_LEN:
                low, high = self.lows[offset], self.highs[offset]
            else:
                low = high = 0
            acc_re += first[0] * low + second[0] * high
            acc_im += first[1] * low + second[1] * high
            self.ops += 2
        sub_re = (acc_re + (1 << 13)) >> 14
        sub_im = (acc_im + (1 << 13)) >> 14
        e_re = clamp(self.fine[f][0] - sub_re, -SAMPLE_MAX, SAMPLE_MAX)
        e_im = clamp(self.fine[f][1] - sub_im, -SAMPLE_MAX, SAMPLE_MAX)
        self.ops += 1
        self.evals += 1
        return (e_re, e_im), e_re * e_re + e_im * e_im

    def vertex(self, minus, centre, plus):
        den = 2 * centre - minus - plus
        num = plus - minus
        if den <= 0:
            return 0
        shift = max(0, den.bit_length() - DIV_BITS)
        quotient = ((abs(num) >> shift) << 6) // (den >> shift)
        self.divides += 1
        quotient = min(quotient, 64)
        return quotient if num >= 0 else -quotient

    def refit(self, start, exclude):
        fm = clamp(start, 1, POINTS - 2)
        moves = 0
        while True:
            values = [self.evaluate(f, exclude) for f in (fm - 1, fm, fm + 1)]
            powers = [v[1] for v in values]
            if moves < HILL_MOVES and powers[0] > powers[1] and fm > 1:
                fm -= 1
                moves += 1
            elif moves < HILL_MOVES and powers[2] > powers[1] and fm < POINTS - 2:
                fm += 1
                moves += 1
            else:
                break
        delta = self.vertex(*powers)
        return Path((fm << FRAC) + delta, values[1][0], powers[1])

    def run(self):
        for _ in range(PATHS):
            best = None
            best_power = -1
            for f in range(SCAN_FIRST, POINTS, SCAN_STRIDE):
                power = self.evaluate(f, None)[1]
                if power > best_power:
                    best, best_power = f, power
            path = self.refit(best, None)
            if self.paths:
                strongest = max(p.power for p in self.paths)
                if (path.power << ORDER_SHIFT) < strongest:
                    break
            self.paths.append(path)
            for _ in range(ROUNDS):
                moved = 0
                for index, old in enumerate(self.paths):
                    start = (old.tau + (1 << (FRAC - 1))) >> FRAC
                    new = self.refit(start, index)
                    moved = max(moved, abs(new.tau - old.tau))
                    self.paths[index] = new
                if moved < SETTLE:
                    break
        return self.paths

    def first_path(self, path_thresh):
        strongest = max(p.power for p in self.paths)
        limit = (strongest >> 19) * path_thresh
        first = None
        for path in self.paths:
            if (path.power >> 3) >= limit and (first is None or path.tau < first.tau):
                first = path
        return first


# Calibration offset from chain c to chain b in 1/1024 sample
CAL_SCALE = 343597  # round(2^24 * 1024 / 50000)


def cal_offset(rx_cal_best, rx_cal_det, bw):
    diff = rx_cal_best - rx_cal_det
    return ((diff * CAL_SCALE << bw) + (1 << 23)) >> 24


def capture(blocks, base, log2n):
    """Fine response from eight zoom blocks: blocks[m] = (samples, bexp)"""
    size = 1 << log2n
    reference = blocks[0][1]
    fine = [None] * POINTS
    for m, (samples, bexp) in enumerate(blocks):
        shift = bexp - reference
        for n, (re, im) in enumerate(samples):
            rel = (n - base) % size
            if m == 0 and rel < SPAN:
                f = FINE * rel
            elif m > 0 and 1 <= rel <= SPAN:
                f = FINE * rel - m
            else:
                continue
            fine[f] = (align(re, shift), align(im, shift))
    return fine


def align(value, shift):
    if shift >= 0:
        return clamp(value << shift, -(1 << 17), (1 << 17) - 1)
    return value >> -shift


def refine(blocks, cross, log2n, words, path_thresh, fit_tol, offset=0):
    """Result (valid, fp_pos, fit_reject) of one credible measurement"""
    cross_fine = (cross << 10) + offset
    base = (cross_fine >> 10) - LEAD
    fine = capture(blocks, base, log2n)
    fit = Fit(fine, words)
    fit.run()
    first = fit.first_path(path_thresh)
    position = (base << 10) + first.tau
    if abs(position - cross_fine) > fit_tol * 128:
        return False, 0, True, fit
    return True, position, False, fit
