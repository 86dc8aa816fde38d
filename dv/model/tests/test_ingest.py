import math

import numpy as np

from swrmodel import channels
from swrmodel import ingest as ig


def test_sine_table_ends():
    assert ig.SINE[0] == 0 and ig.SINE[256] == 65536 and len(ig.SINE) == 257


def test_sincos_error_below_five():
    worst = 0
    for phase in range(0, 1 << 24, 4099):
        cos, sin = ig.sincos(phase)
        angle = 2 * math.pi * phase / (1 << 24)
        worst = max(worst, abs(cos - 65536 * math.cos(angle)), abs(sin - 65536 * math.sin(angle)))
    assert worst < 5


def test_window_is_raised_cosine():
    for r in range(8):
        weight = ig.window_weight(r, 100, 8)
        assert abs(weight / 256 - math.sin(math.pi * (r + 0.5) / 16) ** 2) < 3e-3
    assert ig.window_weight(50, 100, 8) == 256
    assert ig.window_weight(99, 100, 8) == ig.window_weight(0, 100, 8)


def test_unit_coefficient_passes_tone():
    yr, yi, clipped = ig.rotate(1234, -567, *ig.coefficient(256, 0))
    assert (yr, yi, clipped) == (1234, -567, False)


def test_walk_emits_n_samples_and_zeroes_nulls():
    tone_map = ig.ToneMap.from_bins(6, take=[-20, -10, 10, 20], null=[0])
    beats = [(100, 0, False)] * 2 + [(999, 999, False)] + [(100, 0, False)] * 2
    out = ig.walk_chain(tone_map, beats, toff=0)
    assert len(out.samples) == 64
    assert out.samples[32] == (0, 0)
    assert out.samples[12] == (100, 0)
    assert out.input_peak == 100
    assert out.record[12] == ((100 + 8) >> 4, 0)


def test_slope_removal_moves_path_earlier():
    channel = channels.single_path(6.5, n_fft=64, bw_mhz=20, snr_db=None, peak_dbfs=-20)
    tone_map = ig.ToneMap.from_bins(6, take=channel.bins)
    out = ig.walk_chain(tone_map, channel.beats(0), toff=512)
    spectrum = np.zeros(64, dtype=complex)
    for j, (yr, yi) in enumerate(out.samples):
        spectrum[(j - 32) % 64] = yr + 1j * yi
    cir = np.abs(np.fft.ifft(spectrum))
    assert int(np.argmax(cir)) == 6


def test_short_count_and_extra_beats():
    tone_map = ig.ToneMap.from_bins(6, take=[1, 2, 3])
    out = ig.walk_chain(tone_map, [(50, 0, False)] * 3, toff=0, tones=2)
    assert out.samples[35] == (0, 0) and out.samples[33] == (50, 0)


def test_best_chain_rule():
    a = ig.ChainOut(0, [], [], 100, 0, 0, False)
    b = ig.ChainOut(1, [], [], 100, 0, 0, False)
    c = ig.ChainOut(2, [], [], 500, 0, 0, True)
    d = ig.ChainOut(3, [], [], 101, 0, 0, False)
    assert ig.best_chain([a, b]) is a
    assert ig.best_chain([c, a]) is a
    assert ig.best_chain([a, c, d]) is d


def test_zoom_pass_zero_returns_record_times_16():
    chain = ig.ChainOut(0, [], [(10, -3)] * 64, 0, 0, 0, False)
    samples, peak, _ = ig.replay_pass(chain, 6, 0)
    assert samples[0] == (160, -48) and peak == 160


def test_code_words():
    tone_map = ig.ToneMap.from_bins(6, take=[-32], null=[-31])
    words = tone_map.words()
    assert len(words) == 4 and words[0] == 0b1001


def test_admission_priority():
    small = ig.ToneMap.from_bins(6, take=channels.default_tones(64))
    big = ig.ToneMap.from_bins(11, take=channels.default_tones(2048), base=4096)
    assert ig.admission(small, 2, 0, enable=False, hit=False) is None
    assert ig.admission(small, 2, 0, hit=False, busy=True) == "MEAS_DROP_NOEVT"
    assert ig.admission(small, 2, 0, busy=True) == "MEAS_DROP_BUSY"
    assert ig.admission(small, 2, 0) == "MEAS_PENDING"
    assert ig.admission(small, 2, 0, first_chain=1) == "MEAS_DROP_COUNT"
    assert ig.admission(big, 4, 3) == "MEAS_PENDING"
    lite = ig.LITE_LIMITS
    assert ig.admission(big, 1, 2, limits=lite) == "MEAS_DROP_SIZE"
    assert ig.admission(small, 3, 0, limits=lite) == "MEAS_DROP_SIZE"
    assert ig.admission(small, 2, 3, limits=lite) == "MEAS_DROP_SIZE"
    assert ig.admission(small, 3, 0, first_chain=1, limits=lite) == "MEAS_DROP_SIZE"
    off_table = ig.ToneMap.from_bins(11, take=channels.default_tones(2048), base=7000)
    assert ig.admission(off_table, 1, 0, limits=lite) == "MEAS_DROP_MAP"
    tapered = ig.ToneMap.from_bins(6, take=range(3, 7), taper=3)
    assert ig.admission(tapered, 1, 0) == "MEAS_DROP_MAP"
    tapered.valid = False
    tapered.taper = 0
    assert ig.admission(tapered, 1, 0) == "MEAS_DROP_MAP"
