import multiprocessing

import numpy as np
import pytest

from swrmodel import channels, cir, measure
from swrmodel.ingest import ToneMap

DET = dict(noise_k=2560, peak_f=655, window=64, precursor=16, min_snr=40)


def config_for(log2n, bins):
    return measure.MeasConfig(tone_map=ToneMap.from_bins(log2n, take=bins), det=DET,
                              tail_start=(1 << log2n) // 2, tail_log2len=log2n - 2,
                              rx_cal=[0] * 16)


@pytest.mark.parametrize("delay,toff", [(5.0, 0), (9.0, 1024), (3.0, -2048), (-2.0, 0)])
def test_single_path_is_found_at_its_delay(delay, toff):
    channel = channels.single_path(delay, n_fft=256, bw_mhz=20, chains=2, snr_db=30, seed=4)
    config = config_for(8, channel.bins)
    beats = [channel.beats(c) for c in range(2)]
    _, summaries, first = measure.detect(config, beats, toff, 0)
    expected = round(delay - toff / 1024)
    assert first.credible
    assert abs(first.peak_idx - expected) <= 1
    assert first.wrapped == (first.cross_idx < 0)


def test_noise_only_is_not_credible():
    channel = channels.noise_only(n_fft=256, bw_mhz=20, chains=2, seed=2)
    config = config_for(8, channel.bins)
    _, _, first = measure.detect(config, [channel.beats(c) for c in range(2)], 0, 0)
    assert not first.credible and first.no_credible


RESET_DET = cir.RESET_DETECTOR

# Tone noise per size whose tail floors stay under three quarters of a power LSB
QUIET_LEVELS = [(6, 45), (7, 30), (8, 45), (9, 45), (9, 60), (10, 45), (10, 90), (11, 45),
                (11, 90), (11, 120)]


def noise_tones(log2n, chains, rms, rng):
    """Gaussian noise of rms LSB per component on the default tones"""
    n = 1 << log2n
    bins = channels.default_tones(n)
    shape = (chains, len(bins))
    values = rng.normal(0.0, rms, shape) + 1j * rng.normal(0.0, rms, shape)
    i, q, sat = channels.quantize(values, 1.0)
    return bins, [list(zip(i[c].tolist(), q[c].tolist(), sat[c].tolist()))
                  for c in range(chains)]


@pytest.mark.parametrize("log2n,rms", QUIET_LEVELS)
def test_noise_under_one_lsb_is_never_credible(log2n, rms):
    rng = np.random.default_rng(1000 * log2n + rms)
    for trial in range(24):
        chains = 1 + trial % 4
        bw = trial % 4
        bins, beats = noise_tones(log2n, chains, rms, rng)
        config = measure.MeasConfig(tone_map=ToneMap.from_bins(log2n, take=bins), det=RESET_DET,
                                    **cir.RESET_TAIL, rx_cal=[0] * 16,
                                    refine_enable=bool(trial & 1), fit_tol=255)
        _, summaries, _ = measure.detect(config, beats, 0, bw)
        floors = [summary.noise_pwr for summary in summaries]
        assert all(floor < 12 for floor in floors), f"trial {trial}: floors {floors}"
        result = measure.measure(config, beats, 0, bw)
        assert not result.valid, f"trial {trial}: {chains} chains, chain {result.chain}, snr {result.snr}"


# Noise alone over floors of one power LSB and more, on the largest map of each build: tones 3
# to 1000 on each side at 2048 points with four chains, and tones 3 to 500 with the five DC
# tones nulled at 1024 points with two chains. The levels in LSB rms per component give
# floors of about 1 to 36 LSBs at 2048 points and 1 to 74 at 1024.
WIDE_MAPS = {
    11: (dict(take=[b for b in range(-1000, 1001) if abs(b) >= 3], taper=48), 4, (190, 240, 300, 1000)),
    10: (dict(take=[b for b in range(-500, 501) if abs(b) >= 3], null=range(-2, 3), taper=32), 2,
         (150, 190, 240, 300, 1000)),
}
SWEEP_CHAINS = 24000  # per size
SWEEP_OVER_ONE_LSB = 20400  # chains per size whose floor must be one power LSB or more
SWEEP_MARGIN = 8  # snr units (3 dB) that every crossing must stay under the reset min_snr
SWEEP_PARTS = 2  # runs of each level, spread over the worker processes
SWEEP_WORKERS = 4


def sweep_part(job):
    """One run of the noise sweep: the chains over one LSB, the snr of each that crosses the
    noise threshold, and every credible measurement"""
    log2n, rms, part, measurements = job
    fields, chains, _ = WIDE_MAPS[log2n]
    tone_map = ToneMap.from_bins(log2n, **fields)
    bins = tone_map.delivered_bins()
    config = measure.MeasConfig(tone_map=tone_map, det=RESET_DET, **cir.RESET_TAIL,
                                rx_cal=[0] * 16, refine_enable=False)
    crossing = dict(RESET_DET, min_snr=0)
    rng = np.random.default_rng([log2n, rms, part])
    over_one_lsb = 0
    snrs = []
    credible = []
    for trial in range(measurements):
        bw = trial % 4
        shape = (chains, len(bins))
        values = rng.normal(0.0, rms, shape) + 1j * rng.normal(0.0, rms, shape)
        i, q, sat = channels.quantize(values, 1.0)
        beats = [list(zip(i[c].tolist(), q[c].tolist(), sat[c].tolist())) for c in range(chains)]
        _, summaries, first = measure.detect(config, beats, 0, bw)
        if first.credible:
            credible.append(f"{rms} LSB rms, part {part}, trial {trial}: chain {first.chain}, "
                            f"snr {first.snr}")
        for summary in summaries:
            if summary.noise_pwr < cir.FLOOR_MIN:
                continue
            over_one_lsb += 1
            found = cir.detect_chain(summary, rx_cal=[0] * 16, **crossing)
            if found.found:
                snrs.append(found.snr)
    return over_one_lsb, snrs, credible


@pytest.mark.parametrize("log2n", sorted(WIDE_MAPS))
def test_noise_over_one_lsb_is_never_credible(log2n):
    """Noise alone at the reset detector registers: some chains cross the noise threshold
    over a floor of one LSB or more, and none of them is credible"""
    _, chains, levels = WIDE_MAPS[log2n]
    measurements = SWEEP_CHAINS // (chains * len(levels) * SWEEP_PARTS)
    jobs = [(log2n, rms, part, measurements) for rms in levels for part in range(SWEEP_PARTS)]
    with multiprocessing.get_context("fork").Pool(SWEEP_WORKERS) as pool:
        parts = pool.map(sweep_part, jobs)
    over_one_lsb = sum(part[0] for part in parts)
    snrs = [snr for part in parts for snr in part[1]]
    credible = [case for part in parts for case in part[2]]
    print(f"{1 << log2n} points: {over_one_lsb} chains over one LSB, {len(snrs)} cross the "
          f"noise threshold, largest snr {max(snrs, default=None)}")
    assert not credible, f"{len(credible)} credible measurements, first: {credible[0]}"
    assert over_one_lsb >= SWEEP_OVER_ONE_LSB, f"{over_one_lsb} chains over one LSB"
    # the sweep must reach the case: chains that only the SNR test rejects
    assert snrs, "no chain crossed the noise threshold"
    assert max(snrs) < RESET_DET["min_snr"] - SWEEP_MARGIN


def test_saturated_estimate_is_not_credible():
    channel = channels.single_path(6.0, n_fft=256, bw_mhz=20, chains=1, peak_dbfs=12, seed=1)
    assert channel.sat.any()
    config = config_for(8, channel.bins)
    _, _, first = measure.detect(config, [channel.beats(0)], 0, 0)
    assert not first.credible and first.sat
