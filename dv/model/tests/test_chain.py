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


def test_saturated_estimate_is_not_credible():
    channel = channels.single_path(6.0, n_fft=256, bw_mhz=20, chains=1, peak_dbfs=12, seed=1)
    assert channel.sat.any()
    config = config_for(8, channel.bins)
    _, _, first = measure.detect(config, [channel.beats(0)], 0, 0)
    assert not first.credible and first.sat
