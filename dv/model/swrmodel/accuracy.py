"""First-path accuracy over the seeded channel set"""

import argparse
import sys

import numpy as np

from . import channels, measure
from .ingest import ToneMap
from .timebase import delay_ps

DETECTOR = dict(noise_k=4096, peak_f=8231, window=64, precursor=64, min_snr=0)
TAPER = 160
PATH_THRESH = 2072
RMS_TARGET_NS = 0.3
P95_TARGET_NS = 0.6


def default_config(channel, det=None, tail_start=512, tail_log2len=8):
    return measure.MeasConfig(
        tone_map=ToneMap.from_bins(10, take=channel.bins, taper=TAPER), det=dict(det or DETECTOR),
        tail_start=tail_start, tail_log2len=tail_log2len, rx_cal=[0] * 16,
        path_thresh=PATH_THRESH, fit_tol=8)


def locate_detector(config, channel):
    """Position from the detector alone (crossing index), for a baseline"""
    _, _, first = measure.detect(config, [channel.beats(c) for c in range(channel.chains)], 0, 2)
    if not first.credible:
        return None
    return first.cross_idx << 10


def locate_refined(config, channel):
    """Position from the full measurement, refinement included"""
    result = measure.measure(config, [channel.beats(c) for c in range(channel.chains)], 0, 2)
    return result.fp_pos if result.valid else None


def error_ns(position, channel):
    """Reported minus true first-path time, with coarse, phase and calibration zero"""
    reported_ps = delay_ps(0, position, 2)
    true_ps = channel.first_path_delay * channel.ts_ps
    return (reported_ps - true_ps) / 1000.0


def run(seeds, locate, chains=4, log=print):
    errors = []
    misses = 0
    for seed in seeds:
        channel = channels.accuracy_channel(seed, chains=chains)
        config = default_config(channel)
        position = locate(config, channel)
        if position is None:
            misses += 1
            log(f"seed {seed}: invalid")
            continue
        errors.append(error_ns(position, channel))
        log(f"seed {seed}: error {errors[-1]:+.3f} ns")
    return summarize(errors, misses)


def summarize(errors, misses):
    """RMS over the valid results; a miss counts as an unbounded error in the percentile"""
    errors = np.abs(np.array(errors, dtype=float))
    count = len(errors) + misses
    padded = np.concatenate([errors, np.full(misses, np.inf)])
    rms = float(np.sqrt(np.mean(errors ** 2))) if len(errors) else float("inf")
    p95 = float(np.percentile(padded, 95)) if count else float("inf")
    return dict(count=count, misses=misses, rms_ns=rms, p95_ns=p95,
                passed=rms <= RMS_TARGET_NS and p95 <= P95_TARGET_NS)


def main(argv=None):
    parser = argparse.ArgumentParser(description="first-path accuracy on the channel set")
    parser.add_argument("--seeds", choices=("target", "development"), default="target")
    parser.add_argument("--chains", type=int, default=4)
    parser.add_argument("--detector-only", action="store_true")
    args = parser.parse_args(argv)
    seeds = channels.TARGET_SEEDS if args.seeds == "target" else channels.DEVELOPMENT_SEEDS
    locate = locate_detector if args.detector_only else locate_refined
    result = run(seeds, locate, args.chains)
    print(f"{result['count']} channels, {result['misses']} invalid, "
          f"RMS {result['rms_ns']:.3f} ns, 95th percentile {result['p95_ns']:.3f} ns, "
          f"target {'met' if result['passed'] else 'missed'}")
    return 0 if result["passed"] else 1


if __name__ == "__main__":
    sys.exit(main())
