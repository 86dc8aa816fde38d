#!/usr/bin/env python3
"""Refinement model study on the development seeds of the accuracy set"""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "dv", "model"))
sys.path.insert(0, HERE)

from swrmodel import channels  # noqa: E402

import fixed  # noqa: E402

N = 1024
TS_NS = 12.5
FINE = fixed.FINE
POINTS = fixed.POINTS
TAPER = 160
PATH_THRESH = 2072  # -15 dB of the strongest path, in 1/65536
DEVELOPMENT = "0:200"


# Build the window and pulse of a tone map
def tone_window(bins, taper):
    """Raised-cosine taper over the outer taper tones of each band edge"""
    weights = np.ones(len(bins))
    if taper == 0:
        return weights
    depth = np.max(np.abs(bins)) - np.abs(bins)
    ramp = depth < taper
    weights[ramp] = np.sin(np.pi * (depth[ramp] + 0.5) / (2 * taper)) ** 2
    return weights


def pulse_table(bins, weights):
    """p(j/8 sample) for j = 0..64, normalized to p(0) = 1"""
    offsets = np.arange(fixed.TABLE_LEN + 1) / FINE
    values = np.array([np.sum(weights * np.cos(2 * np.pi * bins * x / N)) for x in offsets])
    return values / values[0]


def table_words(bins, weights):
    values = pulse_table(bins, weights)
    return fixed.pulse_entries([int(round(v * fixed.PULSE_ONE)) for v in values])


def pulse(table, x):
    """Pulse at x fine steps, linear interpolation, zero from 8 samples on"""
    x = np.abs(np.asarray(x, dtype=float))
    index = np.floor(x).astype(int)
    frac = x - index
    inside = index < fixed.TABLE_LEN
    index = np.minimum(index, fixed.TABLE_LEN - 1)
    return np.where(inside, table[index] * (1 - frac) + table[index + 1] * frac, 0.0)


def cir(values, bins, weights, shift=0.0):
    """Band-limited response at n - shift for n = 0..N-1"""
    grid = np.zeros(N, dtype=complex)
    grid[bins % N] = values * weights * np.exp(-2j * np.pi * bins * shift / N)
    return np.fft.ifft(grid) * N


class Detector:
    """Floating-point stand-in for the first-path detector"""

    def __init__(self, peak_db=-9.0, noise_k=16.0, window=64, precursor=64,
                 tail=(512, 896), min_snr_db=10.0):
        self.peak_f = 10 ** (peak_db / 10)
        self.noise_k = noise_k
        self.window = window
        self.precursor = precursor
        self.tail = tail
        self.min_snr = 10 ** (min_snr_db / 10)

    def chain(self, power):
        noise = np.mean(power[self.tail[0]:self.tail[1]])
        peak_idx = int(np.argmax(power))
        thresh = max(noise * self.noise_k, power[peak_idx] * self.peak_f)
        cross = peak_idx
        for back in range(self.window - 1, -1, -1):
            if power[(peak_idx - back) % N] >= thresh:
                cross = (peak_idx - back) % N
                break
        local = cross
        while local != peak_idx and power[(local + 1) % N] >= power[local]:
            local = (local + 1) % N

        def signed(index):
            return index - N if index >= N - self.precursor else index
        return dict(cross=signed(cross), peak=signed(local),
                    credible=power[local] / noise >= self.min_snr)


# Zoom the best chain
def zoom(values, bins, weights, base):
    """Fine response at base + f/8 in floating point"""
    fine = np.zeros(POINTS, dtype=complex)
    for m in range(FINE):
        out = cir(values, bins, weights, shift=m / FINE)
        for f in range(POINTS):
            if f % FINE == (FINE - m) % FINE:
                fine[f] = out[(base + (f + m) // FINE) % N]
    return fine


def zoom_blocks(values, bins, weights):
    """Eight 18-bit zoom blocks scaled as the IFFT's input bound would"""
    windowed = values * weights
    bound = N * 2 * max(np.max(np.abs(windowed.real)), np.max(np.abs(windowed.imag)))
    bexp = max(0, int(np.ceil(np.log2(bound))) - 17)
    blocks = []
    for m in range(FINE):
        out = cir(values, bins, weights, shift=m / FINE) / (1 << bexp)
        samples = list(zip(np.round(out.real).astype(int).tolist(),
                           np.round(out.imag).astype(int).tolist()))
        blocks.append((samples, bexp))
    return blocks


# Floating-point fits
def vertex(e, fm):
    p = np.abs(e[fm - 1:fm + 2]) ** 2
    den = 2 * p[1] - p[0] - p[2]
    delta = 0.0 if den <= 0 else float(np.clip((p[2] - p[0]) / (2 * den), -0.5, 0.5))
    return fm + delta, e[fm]


def fit_greedy(fine, table, paths, rounds):
    """Strongest-first extraction, then re-estimation rounds over the list"""
    e = fine.copy()
    grid = np.arange(POINTS)
    found = []
    for _ in range(paths):
        fm = 1 + int(np.argmax(np.abs(e[1:-1]) ** 2))
        tau, amp = vertex(e, fm)
        e -= amp * pulse(table, grid - tau)
        found.append([tau, amp])
    for _ in range(rounds):
        for item in found:
            e += item[1] * pulse(table, grid - item[0])
            low = max(1, int(round(item[0])) - 8)
            high = min(POINTS - 2, int(round(item[0])) + 8)
            fm = low + int(np.argmax(np.abs(e[low:high + 1]) ** 2))
            item[0], item[1] = vertex(e, fm)
            e -= item[1] * pulse(table, grid - item[0])
    return found


def fit_relax(fine, table, paths, rounds, stride=4, order_db=-30.0, settle=1 / 16):
    """Every path re-estimated after each new one, residual formed on demand"""
    found = []

    def residual(f, exclude):
        value = fine[f]
        for index, (tau, amp) in enumerate(found):
            if index != exclude:
                value -= amp * pulse(table, f - tau)
        return value

    def local(fm, exclude):
        fm = min(max(fm, 1), POINTS - 2)
        for _ in range(8):
            power = [abs(residual(f, exclude)) ** 2 for f in (fm - 1, fm, fm + 1)]
            if power[0] > power[1] and fm > 1:
                fm -= 1
            elif power[2] > power[1] and fm < POINTS - 2:
                fm += 1
            else:
                break
        values = np.array([residual(f, exclude) for f in range(fm - 1, fm + 2)])
        tau, amp = vertex(values, 1)
        return tau - 1 + fm, amp

    for _ in range(paths):
        grid = list(range(stride // 2, POINTS - 1, stride))
        fm = grid[int(np.argmax([abs(residual(f, None)) ** 2 for f in grid]))]
        tau, amp = local(fm, None)
        if found and abs(amp) ** 2 < max(abs(a) ** 2 for _, a in found) * 10 ** (order_db / 10):
            break
        found.append([tau, amp])
        for _ in range(rounds):
            moved = 0.0
            for index, item in enumerate(found):
                tau, amp = local(int(round(item[0])), index)
                moved = max(moved, abs(tau - item[0]))
                item[0], item[1] = tau, amp
            if moved < settle:
                break
    return found


def earliest(found, thresh_db):
    strongest = max(abs(amp) ** 2 for _, amp in found)
    return min(tau for tau, amp in found if abs(amp) ** 2 >= strongest * 10 ** (thresh_db / 10))


# One channel of the accuracy set
def detect(channel, chains, weights, detector):
    results = []
    energies = []
    for chain in range(chains):
        values = channel.i[chain] + 1j * channel.q[chain]
        results.append(detector.chain(np.abs(cir(values, channel.bins, weights)) ** 2))
        energies.append(np.sum(np.abs(values) ** 2))
    credible = [r for r in results if r["credible"]]
    if not credible:
        return None, None
    return min(credible, key=lambda r: r["cross"]), int(np.argmax(energies))


def measure(seed, opts):
    """Error in ns of one channel, or None with the reason of an invalid result"""
    channel = channels.accuracy_channel(seed, chains=4)
    bins = channel.bins
    weights = tone_window(bins, opts.taper)
    combined, best = detect(channel, opts.chains, weights, Detector(opts.peak_db))
    if combined is None:
        return None, "no credible chain"
    values = channel.i[best] + 1j * channel.q[best]
    if opts.variant == "fixed":
        blocks = zoom_blocks(values, bins, weights)
        valid, position, _, _ = fixed.refine(blocks, combined["cross"], 10,
                                             table_words(bins, weights),
                                             opts.path_thresh, opts.fit_tol)
        if not valid:
            return None, "fit_tol"
        return (position / 1024 - channel.first_path_delay) * TS_NS, None
    base = combined["cross"] - fixed.LEAD
    fine = zoom(values, bins, weights, base)
    table = pulse_table(bins, weights)
    if opts.variant == "peak":
        power = np.abs(fine) ** 2
        fm = FINE * (combined["peak"] - base)
        while 1 < fm < POINTS - 2 and max(power[fm - 1], power[fm + 1]) > power[fm]:
            fm += 1 if power[fm + 1] > power[fm - 1] else -1
        tau = vertex(fine, fm)[0]
    elif opts.variant == "greedy":
        tau = earliest(fit_greedy(fine, table, opts.paths, opts.rounds), -15.0)
    else:
        tau = earliest(fit_relax(fine, table, opts.paths, opts.rounds), -15.0)
    if abs(base + tau / FINE - combined["cross"]) * FINE > opts.fit_tol:
        return None, "fit_tol"
    return (base + tau / FINE - channel.first_path_delay) * TS_NS, None


def report(errors, misses, title):
    errors = np.abs(np.array(errors, dtype=float))
    padded = np.concatenate([errors, np.full(sum(misses.values()), 1e12)])
    rms = np.sqrt(np.mean(errors ** 2)) if len(errors) else np.inf
    p95 = np.percentile(padded, 95, method="higher")
    p95_text = "inf" if p95 >= 1e12 else f"{p95:.3f}"
    print(f"{title}: RMS {rms:.3f} ns over {len(errors)} valid, "
          f"95th percentile {p95_text} ns, invalid {misses or 0}")


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("variant", choices=("fixed", "relax", "greedy", "peak"))
    parser.add_argument("--seeds", default=DEVELOPMENT, help="first:last, development by default")
    parser.add_argument("--chains", type=int, default=4)
    parser.add_argument("--taper", type=int, default=TAPER)
    parser.add_argument("--peak-db", type=float, default=-9.0)
    parser.add_argument("--paths", type=int, default=fixed.PATHS)
    parser.add_argument("--rounds", type=int, default=8)
    parser.add_argument("--path-thresh", type=int, default=PATH_THRESH)
    parser.add_argument("--fit-tol", type=int, default=8, help="in 1/8 sample")
    opts = parser.parse_args(argv)
    first, last = (int(v) for v in opts.seeds.split(":"))
    errors = []
    misses = {}
    for seed in range(first, last):
        error, why = measure(seed, opts)
        if error is None:
            misses[why] = misses.get(why, 0) + 1
            print(f"seed {seed}: invalid ({why})", flush=True)
        else:
            errors.append(error)
            print(f"seed {seed}: {error:+.3f} ns", flush=True)
    report(errors, misses, f"{opts.variant}, {opts.chains} chains, seeds {opts.seeds}")


if __name__ == "__main__":
    main()
