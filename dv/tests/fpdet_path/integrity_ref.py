"""Ranging-integrity causes 1 to 3 of a measurement, from the formulas of the specification."""

BLOCKS = 64
MAX_PREPATH_BLOCKS = 8

LEAD, SPREAD, PREPATH = 1, 2, 4
FLOOR_MIN = 16  # one power LSB in the 20.4 noise floor

DEFAULTS = {
    "lead_en": 1,
    "spread_en": 1,
    "prepath_en": 1,
    "lead_span": 24,
    "spread_ps": 50000,
    "prepath_span": 64,
    "prepath_guard": 8,
    "prepath_k": 0x4000,
}


def window_length(cfg, n):
    return min(max(int(cfg["window"]), 1), n)


def crossing_index(detection, n):
    return detection.cross_delay % n


def lead_of(summary, detection, cfg):
    """Lead of the first path over the peak, in window positions."""
    n = 1 << summary.log2n
    span = window_length(cfg, n)
    start = (summary.peak_idx - span + 1) % n
    position = (crossing_index(detection, n) - start) % n
    return span - 1 - position


def prepath_blocks(summary, detection, cfg):
    """Block numbers that the pre-path check reads, nearest the guard first."""
    n = 1 << summary.log2n
    size = n // BLOCKS
    index = crossing_index(detection, n)
    guard = min(int(cfg["prepath_guard"]), n - 1)
    reach = min(guard + int(cfg["prepath_span"]), n - 1)
    first = index // size
    guard_block = (index - guard) // size
    far_block = (index - reach) // size
    count = min(MAX_PREPATH_BLOCKS, guard_block - far_block, BLOCKS - 1 - (first - guard_block))
    return [(guard_block - k) % BLOCKS for k in range(1, count + 1)]


def prepath_threshold(summary, cfg):
    """T_pre over the detector's floor, the noise floor taken as at least one power LSB."""
    return (max(summary.noise_pwr, FLOOR_MIN) * int(cfg["prepath_k"])) >> 12


def prepath_of(summary, detection, cfg):
    blocks = prepath_blocks(summary, detection, cfg)
    if not blocks:
        return False
    return max(summary.block_max[block] for block in blocks) > prepath_threshold(summary, cfg)


def prepath_reads(summary, detection, cfg):
    """Block-maximum reads that the check makes on a chain, beside those of the search."""
    if not detection.found or not cfg["prepath_en"]:
        return 0
    return len(prepath_blocks(summary, detection, cfg))


def causes(summaries, detections, cfg):
    """Cause bits (lead bit 0, spread bit 1, pre-path bit 2) of the combined first path."""
    best = None
    for summary, detection in zip(summaries, detections):
        if detection.credible and (best is None or detection.calibrated_ps < best[1].calibrated_ps):
            best = (summary, detection)
    if best is None:
        return 0
    summary, detection = best
    bits = 0
    if cfg["lead_en"] and lead_of(summary, detection, cfg) > int(cfg["lead_span"]):
        bits |= LEAD
    times = sorted(d.calibrated_ps for d in detections if d.credible)
    if cfg["spread_en"] and len(times) >= 2 and times[1] - times[0] > int(cfg["spread_ps"]):
        bits |= SPREAD
    if cfg["prepath_en"] and prepath_of(summary, detection, cfg):
        bits |= PREPATH
    return bits
