"""CIR power, noise floor, first-path detection and chain combining"""

from dataclasses import dataclass, field

from .pkg import P

PWR_MAX = (1 << P["PWR_W"]) - 1
SAMPLE_PERIOD_PS = (50000, 25000, 12500, 6250)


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


def detect_chain(summary, noise_k, peak_f, window, precursor, min_snr, rx_cal):
    """First path of one chain; rx_cal is the 16-entry signed table"""
    n = 1 << summary.log2n
    power = summary.power
    t_noise = (summary.noise_pwr * int(noise_k)) >> 12
    t_peak = (summary.peak_pwr * int(peak_f)) >> 16
    threshold = max(t_noise, t_peak)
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
    snr = min(255, max(0, log8(fp_pwr) - log8(summary.noise_pwr) + 32))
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
    chains: list = field(default_factory=list, repr=False)


def combine(summaries, detections):
    """Earliest credible chain in calibrated time, first arrival on a tie"""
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
    return FirstPath(last.tag, last.bw, last.log2n, True, chain=best.chain, bexp=best.bexp,
                     cross_idx=best.cross_delay, peak_idx=best.peak_delay,
                     fp_pwr=best.fp_pwr, snr=best.snr, los_ratio=best.los_ratio,
                     los_spacing=best.los_spacing, no_credible=False,
                     wrapped=best.wrapped, sat=sat, ovf=ovf, chains=detections)


def detect_measurement(summaries, det_cfg, rx_cal):
    """Detection of every chain, then the combined result"""
    detections = [detect_chain(s, det_cfg["noise_k"], det_cfg["peak_f"], det_cfg["window"],
                               det_cfg["precursor"], det_cfg["min_snr"], rx_cal)
                  for s in summaries]
    return combine(summaries, detections)
