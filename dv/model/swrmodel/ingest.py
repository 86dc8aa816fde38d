"""Channel-estimate ingest: tone-map walk, window, derotation, record buffers"""

import math
from dataclasses import dataclass, field

PHASE_W = 24
FULL = 65536
WEIGHT_FULL = 256
SINE = [int(math.floor(FULL * math.sin(math.pi * i / 512) + 0.5)) for i in range(257)]

CODE_ZERO = 0
CODE_TAKE = 1
CODE_NULL = 2
CODE_RESERVED = 3


def clip(value, limit):
    return max(-limit, min(limit, value))


def sincos(phase):
    """(cos, sin) of a 24-bit phase, from the quarter-wave table"""
    phase &= (1 << PHASE_W) - 1
    quadrant = phase >> 22
    k = (phase >> 14) & 0xFF
    fine = phase & 0x3FFF
    s0 = SINE[k]
    c0 = SINE[256 - k]
    h = fine >> 5
    g = 3 * h + (h >> 3) + (h >> 6)
    sa = min(FULL, s0 + (((c0 >> 8) * g) >> 10))
    ca = max(0, c0 - (((s0 >> 8) * g) >> 10))
    return ((ca, sa), (-sa, ca), (-ca, -sa), (sa, -ca))[quadrant]


def coarse_cos(phase):
    phase &= (1 << PHASE_W) - 1
    quadrant = phase >> 22
    k = (phase >> 14) & 0xFF
    return (SINE[256 - k], -SINE[k], -SINE[256 - k], SINE[k])[quadrant]


def window_weight(r, tones, taper):
    """Raised-cosine weight of tone number r, 0 to 256"""
    if taper == 0:
        return WEIGHT_FULL
    step = (1 << 22) // taper
    if taper <= r < tones - taper:
        return WEIGHT_FULL
    if r >= tones - taper:
        r = tones - 1 - r
    return (FULL + WEIGHT_FULL - coarse_cos(((2 * r + 1) * step) % (1 << PHASE_W))) >> 9


def coefficient(weight, phase):
    cos, sin = sincos(phase)
    return (weight * cos + (1 << 7)) >> 8, (weight * sin + (1 << 7)) >> 8


def rotate(xr, xi, cr, ci):
    """Complex product rounded to 16 bits; returns (yr, yi, clipped)"""
    pr = xr * cr - xi * ci
    pi = xr * ci + xi * cr
    yr = (pr + (1 << 15)) >> 16
    yi = (pi + (1 << 15)) >> 16
    clipped = abs(yr) > 32767 or abs(yi) > 32767
    return clip(yr, 32767), clip(yi, 32767), clipped


def record_component(value):
    return clip((value + 8) >> 4, 2047)


def slope_phase(j, n_log2, toff):
    n = 1 << n_log2
    return ((j - n // 2) * toff * (1 << (14 - n_log2))) % (1 << PHASE_W)


def zoom_phase(j, n_log2, zoom_pass):
    n = 1 << n_log2
    return ((n // 2 - j) * zoom_pass * (1 << (21 - n_log2))) % (1 << PHASE_W)


@dataclass
class ToneMap:
    log2n: int
    codes: list  # N codes, bin j = subcarrier j - N/2
    taper: int = 0
    base: int = 0
    valid: bool = True

    @property
    def n(self):
        return 1 << self.log2n

    @property
    def tone_count(self):
        return sum(1 for code in self.codes if code in (CODE_TAKE, CODE_NULL))

    @classmethod
    def from_bins(cls, log2n, take, null=(), taper=0, base=0):
        """Map with code 1 on the 'take' subcarriers and 2 on the 'null' ones"""
        n = 1 << log2n
        codes = [CODE_ZERO] * n
        for subcarrier in take:
            codes[int(subcarrier) + n // 2] = CODE_TAKE
        for subcarrier in null:
            codes[int(subcarrier) + n // 2] = CODE_NULL
        return cls(log2n, codes, taper, base)

    def delivered_bins(self):
        """Subcarriers the PHY must deliver, in order"""
        n = self.n
        return [j - n // 2 for j, code in enumerate(self.codes) if code in (CODE_TAKE, CODE_NULL)]

    def words(self):
        """Code-table words (16 codes each) from this map's base"""
        codes = list(self.codes)
        words = []
        for start in range(0, len(codes), 16):
            word = 0
            for i, code in enumerate(codes[start:start + 16]):
                word |= (code & 3) << (2 * i)
            words.append(word)
        return words


@dataclass
class ChainOut:
    chain: int
    samples: list  # N (yr, yi)
    record: list  # N (rr, ri)
    energy: int
    input_peak: int
    output_peak: int
    sat: bool


def walk_chain(tone_map, beats, toff, chain=0, tones=None):
    """One chain through the walk; beats are (i, q, sat) in arrival order

    tones is the descriptor's tone count T (defaults to the map's count).
    """
    n = tone_map.n
    count = tone_map.tone_count if tones is None else tones
    samples, record = [], []
    taken = 0
    input_peak = 0
    sat = any(beat[2] for beat in beats[:count])
    for j in range(n):
        code = tone_map.codes[j]
        if code in (CODE_TAKE, CODE_NULL) and taken < count:
            xr, xi, _ = beats[taken]
            r = taken
            taken += 1
            if code == CODE_TAKE:
                input_peak = max(input_peak, abs(xr), abs(xi))
                weight = window_weight(r, count, tone_map.taper)
                cr, ci = coefficient(weight, slope_phase(j, tone_map.log2n, toff))
                yr, yi, clipped = rotate(xr, xi, cr, ci)
                sat = sat or clipped
                samples.append((yr, yi))
                continue
        samples.append((0, 0))
    for yr, yi in samples:
        record.append((record_component(yr), record_component(yi)))
    energy = sum(rr * rr + ri * ri for rr, ri in record)
    output_peak = max(max(abs(yr), abs(yi)) for yr, yi in samples)
    return ChainOut(chain, samples, record, energy, input_peak, output_peak, sat)


def better(candidate, best):
    """Best-chain rule: unsaturated wins, then strictly larger energy"""
    if best is None:
        return True
    if candidate.sat != best.sat:
        return not candidate.sat
    return candidate.energy > best.energy


def best_chain(chains):
    best = None
    for chain in chains:
        if better(chain, best):
            best = chain
    return best


def replay_pass(best, log2n, zoom_pass):
    """Samples of zoom pass m from the best chain's record"""
    samples = []
    clipped_any = False
    for j, (rr, ri) in enumerate(best.record):
        cr, ci = coefficient(WEIGHT_FULL, zoom_phase(j, log2n, zoom_pass))
        yr, yi, clipped = rotate(rr * 16, ri * 16, cr, ci)
        clipped_any = clipped_any or clipped
        samples.append((yr, yi))
    peak = max(max(abs(yr), abs(yi)) for yr, yi in samples)
    return samples, peak, best.sat or clipped_any


# Build limits: chains, largest log2 N and largest bandwidth code
FULL_LIMITS = (4, 11, 3)
LITE_LIMITS = (2, 10, 2)
CODE_TABLE = 8192


@dataclass
class Descriptor:
    """Descriptor fields as the host writes them, whatever the code table holds"""
    valid: bool
    log2n: int
    base: int
    tone_count: int
    taper: int


def admission(tone_map, chains, bw, first_chain=0, enable=True, hit=True, busy=False,
              limits=FULL_LIMITS):
    """Status decided on the first beat of a measurement, None when it is ignored

    tone_map is the descriptor the RX event names (valid, log2n, base,
    tone_count, taper) and chains the chain count of the event.
    """
    if not enable:
        return None
    if not hit:
        return "MEAS_DROP_NOEVT"
    if busy:
        return "MEAS_DROP_BUSY"
    log2n = tone_map.log2n
    tones = tone_map.tone_count
    if (not tone_map.valid or not 6 <= log2n <= 11 or tones == 0 or tones > (1 << log2n)
            or 2 * tone_map.taper > tones or (tone_map.base & ~15) + (1 << log2n) > CODE_TABLE):
        return "MEAS_DROP_MAP"
    max_chains, max_log2n, max_bw = limits
    if log2n > max_log2n or chains > max_chains or bw > max_bw:
        return "MEAS_DROP_SIZE"
    if first_chain != 0:
        return "MEAS_DROP_COUNT"
    return "MEAS_PENDING"


@dataclass
class Measurement:
    chains: list = field(default_factory=list)
    best: ChainOut = None


def ingest(tone_map, chain_beats, toff):
    """Every chain of an admitted measurement, and the best chain"""
    out = Measurement()
    for chain, beats in enumerate(chain_beats):
        out.chains.append(walk_chain(tone_map, beats, toff, chain))
    out.best = best_chain(out.chains)
    return out
