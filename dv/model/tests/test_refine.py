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


# Calibration differences at the extremes and the two directed cases, per bandwidth
OFFSET_CASES = [
    (65535, 0, 1342), (-65535, 0, -1342), (65535, 1, 2684), (-65535, 1, -2684),
    (65535, 2, 5369), (-65535, 2, -5369), (65535, 3, 10737), (-65535, 3, -10737),
    (-40000, 3, -6554), (-60000, 2, -4915), (1, 3, 0), (-1, 0, 0),
]


@pytest.mark.parametrize("diff,bw,expected", OFFSET_CASES)
def test_calibration_offset_is_exact(diff, bw, expected):
    exact = (diff * refine.CAL_RECIP * 2 ** bw + 2 ** 23) // 2 ** 24
    assert refine.calibration_offset(diff, bw) == exact == expected
    ts_ps = 50000 >> bw
    assert abs(refine.calibration_offset(diff, bw) - diff * 1024 / ts_ps) <= 0.5 + 1e-3


def test_window_follows_a_large_calibration_difference():
    # chain 1 three times stronger, so the fit runs on it while the detector picks chain 0
    channel = channels.make_channel(
        [[channels.Path(12.2, 1.0 + 0j)], [channels.Path(5.8, 3.0 + 0j)]],
        n_fft=64, bw_mhz=160, bins=channels.default_tones(64), snr_db=None)
    tone_map = ToneMap.from_bins(6, take=channels.default_tones(64))
    rx_cal = [0] * 16
    rx_cal[3], rx_cal[7] = 20000, -20000
    config = measure.MeasConfig(tone_map=tone_map, det=dict(noise_k=4096, peak_f=8231, window=32,
                                                            precursor=16, min_snr=27),
                                tail_start=32, tail_log2len=4, rx_cal=rx_cal, fit_tol=255,
                                path_thresh=2072)
    beats = [channel.beats(c) for c in range(2)]
    path, _, first = measure.detect(config, beats, 0, 3)
    assert first.credible and first.chain == 0 and path.best.chain == 1
    result = refine.refine(config, path, first, 3)
    assert result.xref == first.cross_idx * 1024 - 6554
    assert result.base == (result.xref >> 10) - 4


def flat_pulse():
    return [16384] + [0] * 64


def test_every_scan_takes_the_first_point_on_a_tie():
    # an all-zero fine response ties every scan point at power 0
    fit = refine.Fit([(0, 0)] * refine.FINE_POINTS, flat_pulse())
    paths = fit.extract()
    assert len(paths) == refine.MAX_PATHS
    assert all(path.tau == 2 * 128 and path.pw == 0 for path in paths)
    assert fit.first_path(2072) is paths[0]


def test_later_scan_with_a_zero_residual_starts_at_two():
    # one point at a scan position, removed exactly by a unit pulse
    fine = [(0, 0)] * refine.FINE_POINTS
    fine[62] = (3000, -1000)
    fit = refine.Fit(fine, flat_pulse())
    assert fit.scan() == 62
    paths = fit.extract()
    assert [(path.tau, path.pw) for path in paths] == [(62 * 128, 3000 ** 2 + 1000 ** 2)]
    assert all(fit.residual(f)[1] == 0 for f in range(refine.FINE_POINTS))
    assert fit.scan() == 2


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
