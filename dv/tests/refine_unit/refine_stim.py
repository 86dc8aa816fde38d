"""Zoom blocks, pulse tables and expected results for the refinement tests"""

import os
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "model", "study"))

import fixed  # noqa: E402

PATH_THRESH = 2072


def tones(n):
    """Bins -edge..-3 and 3..edge, the 80 MHz layout scaled to n points"""
    edge = (500 * n) // 1024
    return np.concatenate([np.arange(-edge, -2), np.arange(3, edge + 1)])


def window(bins, taper):
    weights = np.ones(len(bins))
    depth = np.max(np.abs(bins)) - np.abs(bins)
    ramp = depth < taper
    weights[ramp] = np.sin(np.pi * (depth[ramp] + 0.5) / (2 * taper)) ** 2
    return weights


class Setup:
    """One tone map: size, tones, window and pulse table"""

    def __init__(self, log2n=8, taper=None):
        self.log2n = log2n
        self.n = 1 << log2n
        self.bins = tones(self.n)
        if taper is None:
            taper = (160 * self.n) // 1024
        self.weights = window(self.bins, taper)
        offsets = np.arange(fixed.TABLE_LEN + 1) / fixed.FINE
        pulse = np.array([np.sum(self.weights * np.cos(2 * np.pi * self.bins * x / self.n))
                          for x in offsets])
        self.words = fixed.pulse_entries(
            [int(round(v)) for v in fixed.PULSE_ONE * pulse / pulse[0]])

    def spectrum(self, paths):
        """Channel on the tones for (delay in samples, complex gain) paths"""
        values = np.zeros(len(self.bins), dtype=complex)
        for delay, gain in paths:
            values += gain * np.exp(-2j * np.pi * self.bins * delay / self.n)
        return values

    def blocks(self, values, noise=0.0, rng=None):
        """Eight zoom blocks of 18-bit samples with their block exponent"""
        if noise and rng is not None:
            values = values + noise * (rng.normal(size=len(values)) +
                                       1j * rng.normal(size=len(values)))
        windowed = values * self.weights
        bound = self.n * 2 * max(np.max(np.abs(windowed.real)), np.max(np.abs(windowed.imag)))
        bexp = max(0, int(np.ceil(np.log2(bound))) - 17)
        result = []
        for m in range(fixed.FINE):
            grid = np.zeros(self.n, dtype=complex)
            grid[self.bins % self.n] = windowed * np.exp(-2j * np.pi * self.bins * m / (8 * self.n))
            out = np.fft.ifft(grid) * self.n / (1 << bexp)
            samples = list(zip(np.round(out.real).astype(int).tolist(),
                               np.round(out.imag).astype(int).tolist()))
            result.append((samples, bexp))
        return result

    def expect(self, blocks, cross, fit_tol=8, offset=0, path_thresh=PATH_THRESH):
        return fixed.refine(blocks, cross, self.log2n, self.words, path_thresh, fit_tol, offset)


def cal_offset(rx_cal, best, detector, bw):
    return fixed.cal_offset(rx_cal[4 * best + bw], rx_cal[4 * detector + bw], bw)


def accuracy_case(seed, chains=4):
    """Zoom blocks, crossing and true delay of one channel of the accuracy set

    The detector is the study's floating-point stand-in, so only the
    refinement is bit exact here.
    """
    import study  # noqa: E402  (pulls in the channel generator)
    from swrmodel import channels  # noqa: E402

    channel = channels.accuracy_channel(seed, chains=4)
    tone_map = Setup(log2n=10)
    combined, best = study.detect(channel, chains, tone_map.weights, study.Detector())
    values = channel.i[best] + 1j * channel.q[best]
    return tone_map, tone_map.blocks(values), combined, best, channel.first_path_delay
