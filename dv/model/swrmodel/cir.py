"""CIR power, noise floor, first-path detection and chain combining"""

from dataclasses import dataclass, field

from . import integrity as integ
from .pkg import P, RESETS

PWR_MAX = (1 << P["PWR_W"]) - 1
SAMPLE_PERIOD_PS = (50000, 25000, 12500, 6250)
BLOCKS = P["BLK_MAX_ENTRIES"]
PREPATH_MAX_BLOCKS = 8
# Smallest noise floor the detector works with: one power LSB in 20.4
FLOOR_MIN = 1 << P["NOISE_FRAC_W"]
# Detector settings and noise tail at the registers' reset values
RESET_DETECTOR = dict(noise_k=RESETS["DET_NOISE_K"], peak_f=RESETS["DET_PEAK_F"],
                      window=RESETS["DET_WINDOW"], precursor=RESETS["DET_PRECURSOR"],
                      min_snr=RESETS["DET_MIN_SNR"])
RESET_TAIL = dict(tail_start=RESETS["CIR_TAIL_START"], tail_log2len=RESETS["CIR_TAIL_LOG2"])


def sample_power(re, im):
    """24-bit power of an 18-bit complex sample"""
    return min(PWR_MAX, (int(re) ** 2 + int(im) ** 2 + (1 << 10)) >> 11)


@dataclass
class ChainSummary:
    tag: int
    bw: int
    chain: int
    last_chain: bool
    log2n: int
    bexp: int
    sat: bool
    ovf: bool
    peak_pwr: int
    peak_idx: int
    noise_pwr: int
    power: list = field(repr=False, default_factory=list)
    block_max: list = field(repr=False, default_factory=list)
    super_max: list = field(repr=False, default_factory=list)


def summarize(samples, log2n, tail_start, tail_log2len, tag=0, bw=0, chain=0,
              last_chain=True, bexp=0, sat=False, ovf=False):
    """Power, peak, block maxima and noise floor of one chain

    samples holds N (re, im) pairs in natural index order.
    """
    n = 1 << log2n
    assert len(samples) == n
    power = [sample_power(re, im) for re, im in samples]
    peak_pwr = max(power)
    peak_idx = power.index(peak_pwr)
    block = n // 64
    block_max = [max(power[j * block:(j + 1) * block]) for j in range(64)]
    super_max = [max(block_max[j * 8:(j + 1) * 8]) for j in range(8)]
    start = int(tail_start) % n
    length_log2 = min(int(tail_log2len), log2n)
    total = sum(power[(start + m) % n] for m in range(1 << length_log2))
    noise_pwr = min(PWR_MAX, (total << 4) >> length_log2)
    return ChainSummary(tag, bw, chain, last_chain, log2n, bexp, bool(sat), bool(ovf),
                        peak_pwr, peak_idx, noise_pwr, power, block_max, super_max)


def log8(value):
    """log2 in 1/8 units with a truncated three-bit mantissa"""
    value = int(value)
    if value <= 0:
        return 0
    exponent = value.bit_length() - 1
    return 8 * exponent + ((value * 8) >> exponent) - 8


@dataclass
class ChainDetection:
    chain: int
    found: bool
    credible: bool
    cross_delay: int = 0
    peak_delay: int = 0
    wrapped: bool = False
    fp_pwr: int = 0
    snr: int = 0
    los_ratio: int = 0
    los_spacing: int = 0
    calibrated_ps: int = 0
    threshold: int = 0
    bexp: int = 0
    sat: bool = False
    ovf: bool = False
    cross_index: int = 0
    lead: int = 0
    prepath_blocks: list = field(default_factory=list)
    prepath_max: int = 0
    prepath_threshold: int = 0
    prepath: bool = False


def prepath_blocks(cross_index, log2n, guard, span):
    """Block maxima read by the pre-path check, nearest the guard first

    Guard and guard plus span are cut to N - 1 samples, then rounded outward to
    whole blocks. Every block from the one touching the guard to the first
    path's own block is left out, and at most 8 blocks are read.
    """
    n = 1 << log2n
    block = n // BLOCKS
    guard = min(guard & integ.SPAN_MASK, n - 1)
    reach = min(guard + (span & integ.SPAN_MASK), n - 1)
    own = cross_index // block
    near = (cross_index - guard) // block
    far = (cross_index - reach) // block
    count = min(PREPATH_MAX_BLOCKS, near - far, BLOCKS - 1 - (own - near))
    return [(near - k) % BLOCKS for k in range(1, count + 1)]


def detector_floor(noise_pwr, floor_min=FLOOR_MIN):
    """Noise floor of the detector's thresholds and SNR, never under one power LSB

    The power words are rounded to whole LSBs, so a tail mean under one LSB
    is measured low, down to 0 when almost every word rounds to 0.
    """
    return max(int(noise_pwr), floor_min)


def prepath_threshold(noise_pwr, prepath_k, floor_min=FLOOR_MIN):
    return (detector_floor(noise_pwr, floor_min) * (int(prepath_k) & 0xFFFF)) >> 12


def detect_chain(summary, noise_k, peak_f, window, precursor, min_snr, rx_cal, integrity=None,
                 floor_min=FLOOR_MIN):
    """First path of one chain; rx_cal is the 16-entry signed table

    integrity holds the thresholds of checks 1 to 3 (integrity.DetectorChecks),
    the register defaults when it is None. floor_min other than FLOOR_MIN
    departs from the specification, for tests that look for the chains the
    floor of one LSB rejects.
    """
    checks = integrity or integ.DetectorChecks()
    n = 1 << summary.log2n
    power = summary.power
    floor = detector_floor(summary.noise_pwr, floor_min)
    t_noise = (floor * int(noise_k)) >> 12
    t_peak = (summary.peak_pwr * int(peak_f)) >> 16
    # at least 1, so a sample of power 0 never crosses
    threshold = max(t_noise, t_peak, 1)
    span = min(max(int(window), 1), n)
    start = (summary.peak_idx - span + 1) % n

    def at(position):
        return power[(start + position) % n]

    result = ChainDetection(summary.chain, False, False, threshold=threshold,
                            bexp=summary.bexp, sat=summary.sat, ovf=summary.ovf)
    crossing = None
    for position in range(span):
        if at(position) >= threshold:
            crossing = position
            break
    if crossing is None:
        return result

    local = crossing
    while True:
        if local == span - 1 or local == crossing + 15 or at(local + 1) < at(local):
            break
        local += 1

    index = (start + crossing) % n
    wrapped = index + int(precursor) >= n
    cross_delay = index - n if wrapped else index
    peak_delay = cross_delay + (local - crossing)
    fp_pwr = at(local)
    snr = min(255, max(0, log8(fp_pwr) - log8(floor) + 32))
    result.found = True
    result.cross_delay = cross_delay
    result.peak_delay = peak_delay
    result.wrapped = wrapped
    result.fp_pwr = fp_pwr
    result.snr = snr
    result.los_ratio = log8(summary.peak_pwr) - log8(fp_pwr)
    result.los_spacing = span - 1 - local
    result.credible = snr >= int(min_snr) and not summary.sat and not summary.ovf
    ts_ps = SAMPLE_PERIOD_PS[summary.bw]
    result.calibrated_ps = cross_delay * ts_ps - int(rx_cal[4 * summary.chain + summary.bw])

    # lead over the peak, and energy ahead of the first path
    result.cross_index = index
    result.lead = span - 1 - crossing
    blocks = prepath_blocks(index, summary.log2n, checks.prepath_guard, checks.prepath_span)
    result.prepath_blocks = blocks
    result.prepath_max = max((summary.block_max[b] for b in blocks), default=0)
    result.prepath_threshold = prepath_threshold(summary.noise_pwr, checks.prepath_k, floor_min)
    result.prepath = bool(blocks) and result.prepath_max > result.prepath_threshold
    return result


@dataclass
class FirstPath:
    """Combined first path, the fields of fp_result_t"""

    tag: int
    bw: int
    log2n: int
    credible: bool
    chain: int = 0
    bexp: int = 0
    cross_idx: int = 0
    peak_idx: int = 0
    fp_pwr: int = 0
    snr: int = 0
    los_ratio: int = 0
    los_spacing: int = 0
    no_credible: bool = True
    wrapped: bool = False
    sat: bool = False
    ovf: bool = False
    integrity: int = 0  # integ_t, bits 2:0
    spread_ps: int = None  # t_b - t_a of the two earliest credible chains
    chains: list = field(default_factory=list, repr=False)


def chain_spread(detections):
    """t_b - t_a of the two earliest credible chains, None with fewer than two"""
    times = sorted(d.calibrated_ps for d in detections if d.credible)
    return times[1] - times[0] if len(times) >= 2 else None


def causes(best, spread, checks):
    """integ_t bits of checks 1 to 3 for the chain that gives the first path"""
    bits = 0
    if checks.lead_en and best.lead > (checks.lead_span & integ.SPAN_MASK):
        bits |= integ.LEAD
    if checks.spread_en and spread is not None and spread > (checks.spread_ps & integ.SPREAD_MASK):
        bits |= integ.SPREAD
    if checks.prepath_en and best.prepath:
        bits |= integ.PREPATH
    return bits


def combine(summaries, detections, integrity=None):
    """Earliest credible chain in calibrated time, first arrival on a tie"""
    checks = integrity or integ.DetectorChecks()
    last = summaries[-1]
    best = None
    for detection in detections:
        if detection.credible and (best is None or detection.calibrated_ps < best.calibrated_ps):
            best = detection
    sat = any(s.sat for s in summaries)
    ovf = any(s.ovf for s in summaries)
    if best is None:
        return FirstPath(last.tag, last.bw, last.log2n, False, sat=sat, ovf=ovf,
                         chains=detections)
    spread = chain_spread(detections)
    return FirstPath(last.tag, last.bw, last.log2n, True, chain=best.chain, bexp=best.bexp,
                     cross_idx=best.cross_delay, peak_idx=best.peak_delay,
                     fp_pwr=best.fp_pwr, snr=best.snr, los_ratio=best.los_ratio,
                     los_spacing=best.los_spacing, no_credible=False,
                     wrapped=best.wrapped, sat=sat, ovf=ovf,
                     integrity=causes(best, spread, checks), spread_ps=spread,
                     chains=detections)


def detect_measurement(summaries, det_cfg, rx_cal):
    """Detection of every chain, then the combined result

    det_cfg may hold the integrity fields of det_cfg_t; missing ones take
    their register defaults.
    """
    checks = integ.DetectorChecks.from_dict(det_cfg)
    detections = [detect_chain(s, det_cfg["noise_k"], det_cfg["peak_f"], det_cfg["window"],
                               det_cfg["precursor"], det_cfg["min_snr"], rx_cal, checks)
                  for s in summaries]
    return combine(summaries, detections, checks)
