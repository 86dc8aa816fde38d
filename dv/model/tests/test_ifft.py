import numpy as np
import pytest

from swrmodel import ifft


def reference(samples, log2n):
    n = 1 << log2n
    spectrum = np.zeros(n, dtype=complex)
    for j, (re, im) in enumerate(samples):
        spectrum[(j - n // 2) % n] = re + 1j * im
    return np.fft.ifft(spectrum) * n


def test_tables_match_spec():
    assert ifft.first_shift(6) == 4 and ifft.first_shift(11) == 8
    assert [ifft.width_after(k) for k in range(10, -1, -1)] == \
        [16, 16, 16, 16, 17, 17, 18, 18, 19, 19, 20]
    assert ifft.TWIDDLE_ROM[0] == 32767
    c, s = ifft.twiddle(np.array([0, 512, 1024, 1536, 256]))
    assert list(c) == [32767, 0, -32767, 0, 23170]
    assert list(s) == [0, 32767, 0, -32767, 23170]


@pytest.mark.parametrize("log2n,peak,shift", [
    (6, 46341, 2), (6, 46340, 1), (6, 23170, 0), (11, 46341, 3), (11, 23171, 2),
    (11, 11586, 1), (11, 11585, 0), (8, 32767, 2), (7, 0, 0)])
def test_output_shift_table(log2n, peak, shift):
    assert ifft.output_shift(peak, log2n) == shift


def test_rounding_ties_to_even():
    values = np.array([1, 3, 5, -1, -3, 2, 6])
    assert list(ifft.rnd(values, 1)) == [0, 2, 2, 0, -2, 1, 3]


def test_impulse_gives_flat_response():
    n = 64
    samples = [(0, 0)] * n
    samples[n // 2] = (1000, 0)  # bin 0
    out, bexp, ovf = ifft.transform(samples, 6)
    assert not ovf
    assert all(abs(re - 1000 / 2 ** bexp) <= 1 and abs(im) <= 1 for re, im in out)


@pytest.mark.parametrize("log2n", range(6, 12))
def test_sqnr_on_full_scale_random(log2n):
    rng = np.random.default_rng(log2n)
    n = 1 << log2n
    samples = [tuple(v) for v in rng.integers(-32768, 32768, (n, 2))]
    out, bexp, ovf = ifft.transform(samples, log2n)
    expected = reference(samples, log2n) / 2 ** bexp
    got = np.array([re + 1j * im for re, im in out])
    error = got - expected
    sqnr = 10 * np.log10(np.mean(np.abs(expected) ** 2) / np.mean(np.abs(error) ** 2))
    assert not ovf
    assert sqnr >= 60.0, f"SQNR {sqnr:.1f} dB at {n} points"


def test_delayed_tone_peaks_at_delay():
    n = 256
    samples = []
    for j in range(n):
        k = j - n // 2
        phase = -2 * np.pi * k * 17 / n
        samples.append((int(round(8000 * np.cos(phase))), int(round(8000 * np.sin(phase)))))
    out, _, _ = ifft.transform(samples, 8)
    power = [re * re + im * im for re, im in out]
    assert int(np.argmax(power)) == 17


def test_low_peak_claim_overflows():
    n = 256
    samples = []
    for j in range(n):
        phase = -2 * np.pi * (j - n // 2) * 9.0 / n + np.pi / 4
        samples.append((int(32767 * np.cos(phase)), int(32767 * np.sin(phase))))
    _, _, ovf = ifft.transform(samples, 8)
    assert not ovf
    _, _, ovf = ifft.transform(samples, 8, peak=100)
    assert ovf



def test_zero_angle_is_not_multiplied():
    # full-scale bin -32 only: every stage sees A = 0 or a zero value, and the
    # output is exactly the rounded input, which a factor 32767/32768 would spoil
    samples = [(0, 0)] * 64
    samples[0] = (32767, 32767)
    out, bexp, ovf = ifft.transform(samples, 6)
    values = {value for value in out}
    magnitudes = {(abs(re), abs(im)) for re, im in values}
    assert len(magnitudes) == 1 and not ovf
