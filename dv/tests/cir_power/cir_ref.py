"""Reference model of CIR power, chain summary and first-path detection.

Written from the CIR section of the interface specification.
"""

PWR_W = 24
PWR_MAX = (1 << PWR_W) - 1
CIR_W = 18
LP_SPAN = 16
SNR_OFFSET = 32


def power(re, im):
    return min(PWR_MAX, (re * re + im * im + (1 << 10)) >> 11)


def summarize(re, im, log2n, tail_start, tail_log2len, sat=False, ovf=False):
    """Power words, block maxima and summary of one chain in natural order."""
    n = 1 << log2n
    pwr = [power(int(re[i]), int(im[i])) for i in range(n)]
    peak = max(pwr)
    block = n // 64
    bmax = [max(pwr[j * block:(j + 1) * block]) for j in range(64)]
    start = tail_start % n
    length_log2 = min(tail_log2len, log2n)
    total = sum(pwr[(start + m) % n] for m in range(1 << length_log2))
    noise = min(PWR_MAX, (total << 4) >> length_log2)
    return {
        "pwr": pwr,
        "bmax": bmax,
        "peak_pwr": peak,
        "peak_idx": pwr.index(peak),
        "noise_pwr": noise,
        "log2n": log2n,
        "sat": bool(sat),
        "ovf": bool(ovf),
    }


def log8(value):
    if value == 0:
        return 0
    exponent = value.bit_length() - 1
    return 8 * exponent + ((value * 8) >> exponent) - 8


def sample_period_ps(bw):
    return 50000 >> bw


def detect_chain(summary, cfg):
    """First path of one chain; cfg has noise_k, peak_f, window, precursor, min_snr."""
    pwr = summary["pwr"]
    n = 1 << summary["log2n"]
    t_noise = (summary["noise_pwr"] * cfg["noise_k"]) >> 12
    t_peak = (summary["peak_pwr"] * cfg["peak_f"]) >> 16
    thresh = max(t_noise, t_peak)
    win = min(max(cfg["window"], 1), n)
    start = (summary["peak_idx"] - win + 1) % n

    def at(pos):
        return pwr[(start + pos) % n]

    result = {"thresh": thresh, "found": False, "credible": False}
    cross = next((q for q in range(win) if at(q) >= thresh), None)
    if cross is None:
        return result
    local = cross
    while True:
        if local == win - 1 or local == cross + LP_SPAN - 1:
            break
        if at(local + 1) < at(local):
            break
        local += 1
    index = (start + cross) % n
    wrapped = index + cfg["precursor"] >= n
    cross_dly = index - n if wrapped else index
    fp_pwr = at(local)
    snr = min(255, max(0, log8(fp_pwr) - log8(summary["noise_pwr"]) + SNR_OFFSET))
    result.update(
        found=True,
        cross_pos=cross,
        cross_idx=cross_dly,
        peak_idx=cross_dly + (local - cross),
        fp_pwr=fp_pwr,
        snr=snr,
        los_ratio=log8(summary["peak_pwr"]) - log8(fp_pwr),
        los_spacing=win - 1 - local,
        wrapped=wrapped,
    )
    result["credible"] = snr >= cfg["min_snr"] and not summary["sat"] and not summary["ovf"]
    return result


def combine(chains, cfg, rx_cal, bw, tag, log2n):
    """chains: list of (chain number, summary, bexp) in arrival order."""
    best = None
    best_time = None
    any_sat = any(summary["sat"] for _, summary, _ in chains)
    any_ovf = any(summary["ovf"] for _, summary, _ in chains)
    for chain, summary, bexp in chains:
        found = detect_chain(summary, cfg)
        if not found["credible"]:
            continue
        time = found["cross_idx"] * sample_period_ps(bw) - rx_cal[4 * chain + bw]
        if best is None or time < best_time:
            best, best_time = dict(found, chain=chain, bexp=bexp), time
    out = {
        "tag": tag,
        "bw": bw,
        "log2n": log2n,
        "credible": int(best is not None),
        "chain": 0,
        "cross_idx": 0,
        "peak_idx": 0,
        "fp_pwr": 0,
        "snr": 0,
        "los_ratio": 0,
        "los_spacing": 0,
        "bexp": 0,
        "no_credible": int(best is None),
        "wrapped": 0,
        "sat": int(any_sat),
        "ovf": int(any_ovf),
    }
    if best is not None:
        for key in ("chain", "cross_idx", "peak_idx", "fp_pwr", "snr", "los_ratio", "los_spacing", "bexp"):
            out[key] = int(best[key])
        out["wrapped"] = int(best["wrapped"])
    return out
