import numpy as np
import pytest

from swrmodel import accuracy, channels, measure, refine
from swrmodel.ingest import ToneMap


def test_pulse_table_is_normalized_and_packed():
    tone_map = ToneMap.from_bins(10, take=channels.default_tones(1024), taper=160)
    table = refine.pulse_table(tone_map)
    assert len(table) == 65 and table[0] == 16384 and table[64] == 0
    assert table[8] < table[0]
    words = refine.pulse_words(table)
    assert len(words) == 32 and words[0] & 0xFFFF == 16384
    assert words[1] & 0xFFFF == table[2] & 0xFFFF and words[31] >> 16 == table[63] & 0xFFFF


def test_path_coefficients_split_the_amplitude():
    path = refine.Path(128 * 3 + 32, (1000, -400), 0)
    u, v = path.coefficients()
    assert v == ((1000 * 32 + 64) >> 7, (-400 * 32 + 64) >> 7)
    assert (u[0] + v[0], u[1] + v[1]) == (1000, -400)


def test_calibration_offset_moves_the_window():
    # 12.5 ns of calibration difference at 80 MHz is one sample
    assert (((12500 * refine.CAL_RECIP) << 2) + (1 << 23)) >> 24 == 1024


@pytest.mark.parametrize("seed", [1000, 1001, 1002])
def test_target_channels_are_refined_close_to_truth(seed):
    channel = channels.accuracy_channel(seed)
    config = accuracy.default_config(channel)
    result = measure.measure(config, [channel.beats(c) for c in range(4)], 0, 2)
    assert result.valid
    assert abs(accuracy.error_ns(result.fp_pos, channel)) < 1.0


def test_fallback_uses_the_local_peak():
    channel = channels.accuracy_channel(1003)
    config = accuracy.default_config(channel)
    config.refine_enable = False
    result = measure.measure(config, [channel.beats(c) for c in range(4)], 0, 2)
    assert result.valid and result.flags["fit_fallback"]
    assert result.fp_pos == result.first_path.peak_idx * 1024


def test_noise_only_gives_invalid():
    channel = channels.noise_only(chains=2, seed=9)
    config = accuracy.default_config(channel)
    config.det["min_snr"] = 40
    result = measure.measure(config, [channel.beats(c) for c in range(2)], 0, 2)
    assert not result.valid and result.fp_pos == 0 and result.flags["no_credible"]


def quiet_beats(bins, chains, rms, seed):
    """Tones of rms LSB per component, zero when rms is 0"""
    rng = np.random.default_rng(seed)
    shape = (chains, len(bins))
    i = np.round(rng.normal(0.0, rms, shape)).astype(int) if rms else np.zeros(shape, int)
    q = np.round(rng.normal(0.0, rms, shape)).astype(int) if rms else np.zeros(shape, int)
    return [list(zip(i[c].tolist(), q[c].tolist(), [False] * len(bins))) for c in range(chains)]


@pytest.mark.parametrize("rms", [0, 16])
@pytest.mark.parametrize("enable,fit_tol", [(False, 8), (True, 255)])
def test_all_zero_power_gives_invalid(rms, enable, fit_tol):
    bins = channels.default_tones(64)
    config = measure.MeasConfig(tone_map=ToneMap.from_bins(6, take=bins),
                                det=dict(noise_k=4096, peak_f=8231, window=32, precursor=16,
                                         min_snr=27),
                                tail_start=32, tail_log2len=4, rx_cal=[0] * 16,
                                refine_enable=enable, fit_tol=fit_tol, path_thresh=2072)
    beats = quiet_beats(bins, 2, rms, 4)
    _, summaries, _ = measure.detect(config, beats, 0, 0)
    assert all(summary.peak_pwr == 0 for summary in summaries)
    result = measure.measure(config, beats, 0, 0)
    assert not result.valid and result.fp_pos == 0 and result.flags["no_credible"]
