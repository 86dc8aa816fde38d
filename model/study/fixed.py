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
REFITS = 80  # re-estimations over the whole fit
SETTLE = 16
NEW_MOVES = 4
ROUND_MOVES = 1
SCAN_STRIDE = 4
SCAN_FIRST = 2
ORDER_SHIFT = 10
DIV_BITS = 24


def clamp(value, low, high):
    return max(low, min(high, value))


def pulse_entries(table):
    """Table words: word k holds P[2k] in [15:0] and P[2k+1] in [31:16]"""
    words = []
    for k in range(TABLE_LEN // 2):
        words.append((table[2 * k] & 0xFFFF) | ((table[2 * k + 1] & 0xFFFF) << 16))
    return words


def pulse_values(words):
    """P[0..64] from the table words, P[64] = 0"""
    def signed16(value):
        return value - (1 << 16) if value & 0x8000 else value
    values = []
    for word in words:
        values += [signed16(word & 0xFFFF), signed16((word >> 16) & 0xFFFF)]
    return values + [0]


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
        self.values = pulse_values(words)
        self.paths = []
        self.refits = 0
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
                low, high = self.values[offset], self.values[offset + 1]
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
        limit = NEW_MOVES if exclude is None else ROUND_MOVES
        while True:
            values = [self.evaluate(f, exclude) for f in (fm - 1, fm, fm + 1)]
            powers = [v[1] for v in values]
            if moves < limit and powers[0] > powers[1] and fm > 1:
                fm -= 1
                moves += 1
            elif moves < limit and powers[2] > powers[1] and fm < POINTS - 2:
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
            spent = False
            for _ in range(ROUNDS):
                moved = 0
                for index, old in enumerate(self.paths):
                    if self.refits == REFITS:
                        spent = True
                        break
                    self.refits += 1
                    start = (old.tau + (1 << (FRAC - 1))) >> FRAC
                    new = self.refit(start, index)
                    moved = max(moved, abs(new.tau - old.tau))
                    self.paths[index] = new
                if spent or moved < SETTLE:
                    break
            if spent:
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
