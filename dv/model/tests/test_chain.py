import numpy as np
import pytest

from swrmodel import channels, measure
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


RESET_DET = dict(noise_k=0x1000, peak_f=0x2027, window=64, precursor=64, min_snr=0x1B)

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
                                    tail_start=512, tail_log2len=8, rx_cal=[0] * 16,
                                    refine_enable=bool(trial & 1), fit_tol=255)
        _, summaries, _ = measure.detect(config, beats, 0, bw)
        floors = [summary.noise_pwr for summary in summaries]
        assert all(floor < 12 for floor in floors), f"trial {trial}: floors {floors}"
        result = measure.measure(config, beats, 0, bw)
        assert not result.valid, f"trial {trial}: {chains} chains, chain {result.chain}, snr {result.snr}"


def test_saturated_estimate_is_not_credible():
    channel = channels.single_path(6.0, n_fft=256, bw_mhz=20, chains=1, peak_dbfs=12, seed=1)
    assert channel.sat.any()
    config = config_for(8, channel.bins)
    _, _, first = measure.detect(config, [channel.beats(0)], 0, 0)
    assert not first.credible and first.sat
