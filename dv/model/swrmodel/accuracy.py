"""First-path accuracy over the seeded channel set"""

import argparse
import math
import sys

import numpy as np

from . import channels, cir, measure
from . import integrity as integ
from .ingest import ToneMap
from .timebase import delay_ps

DETECTOR = dict(noise_k=4096, peak_f=8231, window=64, precursor=64, min_snr=0)

# Detector registers as make accuracy programs them
RUN_DETECTOR = dict(DETECTOR, min_snr=40)
TAPER = 160
PATH_THRESH = 2072
RMS_TARGET_NS = 0.3
P95_TARGET_NS = 0.6


def default_config(channel, det=None, tail_start=512, tail_log2len=8):
    return measure.MeasConfig(
        tone_map=ToneMap.from_bins(10, take=channel.bins, taper=TAPER), det=dict(det or DETECTOR),
        tail_start=tail_start, tail_log2len=tail_log2len, rx_cal=[0] * 16,
        path_thresh=PATH_THRESH, fit_tol=8)


def locate_detector(config, channel, toff=0):
    """Position from the detector alone (crossing index), for a baseline"""
    _, _, first = measure.detect(config, [channel.beats(c) for c in range(channel.chains)], toff, 2)
    if not first.credible:
        return None, 0
    return first.cross_idx << 10, first.integrity


def locate_refined(config, channel, toff=0):
    """Position from the full measurement, refinement included"""
    result = measure.measure(config, [channel.beats(c) for c in range(channel.chains)], toff, 2)
    return (result.fp_pos if result.valid else None), result.integrity


def error_ns(position, channel, toff=0):
    """Reported minus true first-path time, with coarse, phase and calibration zero

    The ingest moves the response toff / 1024 sample earlier, so the true
    position moves with it.
    """
    reported_ps = delay_ps(0, position, 2)
    true_ps = (channel.first_path_delay - toff / 1024) * channel.ts_ps
    return (reported_ps - true_ps) / 1000.0


def run(seeds, locate, chains=4, det=None, log=print):
    """Error of every channel with its own timing offset, as make accuracy measures it"""
    errors = []
    misses = 0
    flagged = []
    for seed in seeds:
        channel = channels.accuracy_channel(seed, chains=chains)
        config = default_config(channel, det or RUN_DETECTOR)
        position, causes = locate(config, channel, channel.toff)
        if causes:
            flagged.append(seed)
            log(f"seed {seed}: flagged {' '.join(integ.names(causes))}")
        if position is None:
            misses += 1
            log(f"seed {seed}: invalid")
            continue
        errors.append(error_ns(position, channel, channel.toff))
        log(f"seed {seed}: error {errors[-1]:+.3f} ns")
    return dict(summarize(errors, misses), flagged=flagged)


def summarize(errors, misses):
    """RMS over the valid results; a miss counts as an unbounded error in the percentile"""
    errors = np.abs(np.array(errors, dtype=float))
    count = len(errors) + misses
    padded = np.concatenate([errors, np.full(misses, np.inf)])
    rms = float(np.sqrt(np.mean(errors ** 2))) if len(errors) else float("inf")
    p95 = float(np.percentile(padded, 95)) if count else float("inf")
    return dict(count=count, misses=misses, rms_ns=rms, p95_ns=p95,
                passed=rms <= RMS_TARGET_NS and p95 <= P95_TARGET_NS)


def integrity_figures(channel, det=None, toff=0):
    """Lead, chain spread and pre-path ratio of one channel, and the causes it gets

    The lead and the pre-path ratio (largest block maximum read over the
    detector's floor, in dB) are those of the chain that gives the first path,
    and also the largest over the credible chains.
    """
    config = default_config(channel, det)
    beats = [channel.beats(c) for c in range(channel.chains)]
    _, summaries, first = measure.detect(config, beats, toff, 2)
    if not first.credible:
        return None

    def ratio_db(chain):
        noise = summaries[chain.chain].noise_pwr
        if not chain.prepath_blocks or chain.prepath_max == 0:
            return -math.inf
        return 10 * math.log10(chain.prepath_max * 16 / cir.detector_floor(noise))

    credible = [c for c in first.chains if c.credible]
    best = next(c for c in credible if c.chain == first.chain)
    return dict(lead=best.lead, lead_any=max(c.lead for c in credible),
                spread_ps=first.spread_ps, prepath_db=ratio_db(best),
                prepath_any_db=max(ratio_db(c) for c in credible),
                credible=len(credible), causes=first.integrity)


def integrity_study(seeds, chains, det=None, toffs=(0,), log=print):
    """Largest lead, spread and pre-path ratio over a seed range, and the flagged channels"""
    worst = dict(lead=0, lead_any=0, spread_ps=0, prepath_db=-math.inf, prepath_any_db=-math.inf)
    flagged = {name: [] for name in integ.CAUSE_NAMES[:3]}
    invalid = 0
    for seed in seeds:
        channel = channels.accuracy_channel(seed, chains=chains)
        for toff in toffs:
            figures = integrity_figures(channel, det, toff)
            if figures is None:
                invalid += 1
                log(f"seed {seed} offset {toff}: no credible chain")
                continue
            log(f"seed {seed} offset {toff}: lead {figures['lead']} ({figures['lead_any']}), "
                f"spread {figures['spread_ps']} ps, pre-path {figures['prepath_db']:.1f} dB "
                f"({figures['prepath_any_db']:.1f} dB), {figures['credible']} credible, "
                f"causes {integ.names(figures['causes'])}")
            for name in worst:
                if figures[name] is not None:
                    worst[name] = max(worst[name], figures[name])
            for name in integ.names(figures["causes"]):
                flagged[name].append((seed, toff))
    return dict(worst=worst, flagged=flagged, invalid=invalid)


def main(argv=None):
    parser = argparse.ArgumentParser(description="first-path accuracy on the channel set")
    parser.add_argument("--seeds", choices=("target", "development"), default="target")
    parser.add_argument("--first-seed", type=int,
                        help="draw 60 channels from this seed on instead of a named set")
    parser.add_argument("--chains", type=int, default=4)
    parser.add_argument("--detector-only", action="store_true")
    parser.add_argument("--integrity", action="store_true",
                        help="report the integrity figures at the register defaults instead")
    parser.add_argument("--min-snr", type=int,
                        help="minimum SNR register (default 0 for --integrity, else 40)")
    args = parser.parse_args(argv)
    seeds = channels.TARGET_SEEDS if args.seeds == "target" else channels.DEVELOPMENT_SEEDS
    if args.first_seed is not None:
        seeds = range(args.first_seed, args.first_seed + len(channels.TARGET_SEEDS))
    if args.integrity:
        det = dict(DETECTOR, min_snr=args.min_snr or 0)
        study = integrity_study(seeds, args.chains, det, toffs=(-300, 0, 300))
        worst = study["worst"]
        print(f"{args.seeds} seeds, {args.chains} chains, min_snr {args.min_snr}: "
              f"largest lead {worst['lead']} samples ({worst['lead_any']} on any credible chain), "
              f"spread {worst['spread_ps']} ps, pre-path {worst['prepath_db']:.1f} dB "
              f"({worst['prepath_any_db']:.1f} dB on any credible chain), "
              f"{study['invalid']} without a credible chain")
        counts = {name: len(found) for name, found in study["flagged"].items()}
        print(f"flagged per cause: {counts}")
        return 0 if not any(counts.values()) else 1
    locate = locate_detector if args.detector_only else locate_refined
    det = RUN_DETECTOR if args.min_snr is None else dict(DETECTOR, min_snr=args.min_snr)
    result = run(seeds, locate, args.chains, det)
    print(f"seeds {seeds.start} to {seeds.stop - 1}, {args.chains} chains: "
          f"{result['count']} channels, {result['misses']} invalid, "
          f"{len(result['flagged'])} flagged, "
          f"RMS {result['rms_ns']:.3f} ns, 95th percentile {result['p95_ns']:.3f} ns, "
          f"target {'met' if result['passed'] else 'missed'}")
    return 0 if result["passed"] and not result["flagged"] else 1


if __name__ == "__main__":
    sys.exit(main())
