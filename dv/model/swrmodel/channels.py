"""Synthetic multipath channel estimates"""

import hashlib
from dataclasses import dataclass, field

import numpy as np

TONE_BITS = 16
TONE_MAX = (1 << (TONE_BITS - 1)) - 1
TONE_MIN = -(1 << (TONE_BITS - 1))

# Seed ranges of the accuracy figure
TARGET_SEEDS = range(1000, 1060)
DEVELOPMENT_SEEDS = range(0, 200)

# Channel class of the accuracy figure: direct-path delay in samples, echo
# count, echo delay after the direct path in ns, amplitude of the echoes
# other than the strongest, and direct-path power below the strongest echo
ACCURACY_DIRECT = (16.0, 32.0)
ACCURACY_ECHOES = (1, 5)
ACCURACY_EXCESS_NS = (10.0, 200.0)
ACCURACY_ECHO_AMPLITUDE = (0.2, 1.0)
ACCURACY_DIRECT_DB = (-6.0, 0.0)

# Receive offsets of an accuracy channel: coarse index in samples, PHY timing
# offset in 1/1024 sample, sub-cycle phase in ps (one 425 MHz cycle)
ACCURACY_COARSE = (-40, 40)
ACCURACY_TOFF = (-300, 300)
PHASE_SPAN_PS = 2352

# Sample period in ps per bandwidth code (20, 40, 80, 160 MHz)
SAMPLE_PERIOD_PS = (50000, 25000, 12500, 6250)
BW_MHZ = (20, 40, 80, 160)


def bw_code(bw_mhz):
    return BW_MHZ.index(int(bw_mhz))


def sample_period_ps(bw_mhz):
    return SAMPLE_PERIOD_PS[bw_code(bw_mhz)]


def default_tones(n_fft, guard=None, dc=3):
    """Bins -edge..-dc and dc..edge, the 80 MHz layout scaled to any size"""
    if guard is None:
        guard = (n_fft // 2) - (500 * n_fft) // 1024
    edge = n_fft // 2 - guard
    negative = np.arange(-edge, -dc + 1)
    positive = np.arange(dc, edge + 1)
    return np.concatenate([negative, positive]).astype(np.int64)


@dataclass
class Path:
    delay: float  # samples
    gain: complex


@dataclass
class Channel:
    """One frame: per-chain estimates on the delivered bins"""

    bw_mhz: int
    n_fft: int
    bins: np.ndarray  # delivered bins in subcarrier order
    paths: list  # per chain, list of Path
    clean: np.ndarray  # (chains, len(bins)) complex, noiseless
    noisy: np.ndarray  # (chains, len(bins)) complex, before quantization
    i: np.ndarray  # (chains, len(bins)) int
    q: np.ndarray
    sat: np.ndarray  # (chains, len(bins)) bool
    cfo_ppm: float = 0.0
    cfo_hz: int = 0
    carrier_hz: float = 5.21e9
    snr_db: float = 25.0
    seed: int = None
    scale: float = 1.0
    extra: dict = field(default_factory=dict)
    coarse: int = None  # RX event fields, or None to let the testbench draw them
    toff: int = None
    rx_phase: int = None

    @property
    def chains(self):
        return self.i.shape[0]

    @property
    def first_path_delay(self):
        """Earliest path delay over all chains, in samples"""
        delays = [path.delay for chain in self.paths for path in chain]
        return min(delays) if delays else None

    @property
    def ts_ps(self):
        return sample_period_ps(self.bw_mhz)

    def beats(self, chain):
        """(i, q, sat) of each delivered bin of one chain"""
        return list(zip(self.i[chain].tolist(), self.q[chain].tolist(),
                        self.sat[chain].tolist()))

    def spectrum(self, chain):
        """Quantized estimate on the full grid, natural bin order"""
        grid = np.zeros(self.n_fft, dtype=complex)
        values = self.i[chain] + 1j * self.q[chain]
        grid[self.bins % self.n_fft] = values
        return grid


def response(paths, bins, n_fft):
    """Frequency response of a path list on the given bins"""
    bins = np.asarray(bins, dtype=float)
    total = np.zeros(len(bins), dtype=complex)
    for path in paths:
        total += path.gain * np.exp(-2j * np.pi * bins * path.delay / n_fft)
    return total


def quantize(values, scale):
    """Scale, round and clip to the 16-bit tone format with saturation flags"""
    scaled = values * scale
    real = np.round(scaled.real)
    imag = np.round(scaled.imag)
    sat = ((real > TONE_MAX) | (real < TONE_MIN) |
           (imag > TONE_MAX) | (imag < TONE_MIN))
    real = np.clip(real, TONE_MIN, TONE_MAX).astype(np.int64)
    imag = np.clip(imag, TONE_MIN, TONE_MAX).astype(np.int64)
    return real, imag, sat


def make_channel(paths, n_fft=1024, bw_mhz=80, bins=None, snr_db=25.0,
                 rng=None, peak_dbfs=-6.0, cfo_ppm=0.0,
                 carrier_hz=5.21e9, seed=None):
    """Build a channel from per-chain path lists

    paths is a list (one entry per chain) of Path lists. The scale is common
    to all chains and puts the largest component at peak_dbfs; a positive
    value drives the estimate into saturation.
    """
    if rng is None:
        rng = np.random.default_rng(seed)
    if bins is None:
        bins = default_tones(n_fft)
    bins = np.asarray(bins, dtype=np.int64)
    chains = len(paths)
    clean = np.array([response(chain, bins, n_fft) for chain in paths])

    # add per-tone noise at the stated SNR
    noisy = clean.copy()
    if snr_db is not None:
        for chain in range(chains):
            signal = np.mean(np.abs(clean[chain]) ** 2)
            sigma = np.sqrt(signal / (10 ** (snr_db / 10)) / 2)
            noise = rng.normal(0.0, sigma, (2, len(bins)))
            noisy[chain] += noise[0] + 1j * noise[1]

    # scale to the tone format
    largest = max(np.max(np.abs(noisy.real)), np.max(np.abs(noisy.imag)))
    scale = (TONE_MAX * 10 ** (peak_dbfs / 20)) / largest
    i, q, sat = quantize(noisy, scale)
    cfo_hz = int(round(cfo_ppm * 1e-6 * carrier_hz))
    return Channel(bw_mhz=bw_mhz, n_fft=n_fft, bins=bins, paths=paths,
                   clean=clean, noisy=noisy, i=i, q=q, sat=sat,
                   cfo_ppm=cfo_ppm, cfo_hz=cfo_hz, carrier_hz=carrier_hz,
                   snr_db=snr_db, seed=seed, scale=scale)


def draw_profile(rng, ts_ns, direct=(2.0, 10.0), echoes=(1, 5),
                 excess_ns=(10.0, 200.0), power_db=(-12.0, 6.0)):
    """Delays in samples and linear amplitudes of a direct path and echoes"""
    delay0 = rng.uniform(*direct)
    count = int(rng.integers(echoes[0], echoes[1] + 1))
    excess = rng.uniform(excess_ns[0], excess_ns[1], count)
    power = rng.uniform(power_db[0], power_db[1], count)
    delays = np.concatenate([[delay0], delay0 + excess / ts_ns])
    amplitudes = np.concatenate([[1.0], 10 ** (power / 20)])
    return delays, amplitudes


def draw_class_profile(rng, ts_ns):
    """Delays in samples and linear amplitudes of one channel of the accuracy class

    One echo, picked at random, has amplitude 1 and the others 0.2 to 1,
    and the direct path lies 0 to 6 dB below the strongest echo.
    """
    delay0 = rng.uniform(*ACCURACY_DIRECT)
    count = int(rng.integers(ACCURACY_ECHOES[0], ACCURACY_ECHOES[1] + 1))
    excess = rng.uniform(ACCURACY_EXCESS_NS[0], ACCURACY_EXCESS_NS[1], count)
    echo = rng.uniform(ACCURACY_ECHO_AMPLITUDE[0], ACCURACY_ECHO_AMPLITUDE[1], count)
    echo[int(rng.integers(count))] = 1.0
    direct = 10 ** (rng.uniform(*ACCURACY_DIRECT_DB) / 20)
    delays = np.concatenate([[delay0], delay0 + excess / ts_ns])
    amplitudes = np.concatenate([[direct], echo])
    return delays, amplitudes


def accuracy_channel(seed, chains=4, peak_dbfs=-6.0, carrier_hz=5.21e9):
    """One channel of the accuracy set (80 MHz, 1024 points)

    Everything the channel holds comes from its seed alone, drawn in a fixed
    order: the profile, the per-chain phases, the CFO, the per-chain noise,
    and last the RX event's coarse index, timing offset and phase. A user
    that ignores the offsets therefore sees the same paths and noise. Every
    chain has the same path delays and powers, each with its own phases.
    """
    rng = np.random.default_rng(seed)
    n_fft = 1024
    bw_mhz = 80
    ts_ns = sample_period_ps(bw_mhz) / 1000.0
    delays, amplitudes = draw_class_profile(rng, ts_ns)
    phases = rng.uniform(0.0, 2 * np.pi, (chains, len(delays)))
    cfo_ppm = rng.uniform(-20.0, 20.0)
    paths = [[Path(float(d), complex(a * np.exp(1j * p)))
              for d, a, p in zip(delays, amplitudes, phases[chain])]
             for chain in range(chains)]
    channel = make_channel(paths, n_fft=n_fft, bw_mhz=bw_mhz,
                           bins=default_tones(n_fft), snr_db=25.0, rng=rng,
                           peak_dbfs=peak_dbfs, cfo_ppm=cfo_ppm,
                           carrier_hz=carrier_hz, seed=seed)

    # draw the receive offsets
    channel.coarse = int(rng.integers(*ACCURACY_COARSE))
    channel.toff = int(rng.integers(*ACCURACY_TOFF))
    channel.rx_phase = int(rng.integers(0, PHASE_SPAN_PS))
    return channel


def accuracy_set(seeds, chains=4):
    """The accuracy channels of a seed list, in its order"""
    return [accuracy_channel(seed, chains=chains) for seed in seeds]


def fingerprint(channel_list):
    """SHA-256 over the tones, flags, CFO and RX offsets of a channel list"""
    digest = hashlib.sha256()
    for channel in channel_list:
        for array in (channel.bins, channel.i, channel.q, channel.sat):
            digest.update(np.ascontiguousarray(array, dtype=np.int64).tobytes())
        fields = (channel.seed, channel.cfo_hz, channel.coarse, channel.toff, channel.rx_phase)
        digest.update(repr(fields).encode())
    return digest.hexdigest()


def random_channel(rng, n_fft, bw_mhz, chains, bins=None, snr_db=25.0,
                   peak_dbfs=-6.0, same_paths=True, max_cfo_ppm=20.0,
                   direct=(2.0, 10.0), carrier_hz=5.21e9):
    """A random multipath channel at any size and bandwidth

    The direct path is the reference, with echoes from -12 to +6 dB about
    it. With same_paths false, each chain draws its own profile.
    """
    ts_ns = sample_period_ps(bw_mhz) / 1000.0
    profiles = []
    delays, amplitudes = draw_profile(rng, ts_ns, direct=direct)
    for chain in range(chains):
        if chain and not same_paths:
            delays, amplitudes = draw_profile(rng, ts_ns, direct=direct)
        phases = rng.uniform(0.0, 2 * np.pi, len(delays))
        profiles.append([Path(float(d), complex(a * np.exp(1j * p)))
                         for d, a, p in zip(delays, amplitudes, phases)])
    cfo_ppm = rng.uniform(-max_cfo_ppm, max_cfo_ppm)
    return make_channel(profiles, n_fft=n_fft, bw_mhz=bw_mhz, bins=bins,
                        snr_db=snr_db, rng=rng, peak_dbfs=peak_dbfs,
                        cfo_ppm=cfo_ppm, carrier_hz=carrier_hz)


def single_path(delay, n_fft=1024, bw_mhz=80, chains=1, bins=None,
                snr_db=None, peak_dbfs=-6.0, seed=0):
    """One path per chain at the given delay, for directed tests"""
    paths = [[Path(float(delay), 1.0 + 0j)] for _ in range(chains)]
    return make_channel(paths, n_fft=n_fft, bw_mhz=bw_mhz, bins=bins,
                        snr_db=snr_db, peak_dbfs=peak_dbfs, seed=seed)


def noise_only(n_fft=1024, bw_mhz=80, chains=1, bins=None, seed=0,
               peak_dbfs=-6.0):
    """White noise with no path, an undetectable first path"""
    rng = np.random.default_rng(seed)
    if bins is None:
        bins = default_tones(n_fft)
    bins = np.asarray(bins, dtype=np.int64)
    values = (rng.normal(size=(chains, len(bins))) +
              1j * rng.normal(size=(chains, len(bins))))
    largest = max(np.max(np.abs(values.real)), np.max(np.abs(values.imag)))
    scale = (TONE_MAX * 10 ** (peak_dbfs / 20)) / largest
    i, q, sat = quantize(values, scale)
    return Channel(bw_mhz=bw_mhz, n_fft=n_fft, bins=bins,
                   paths=[[] for _ in range(chains)],
                   clean=np.zeros_like(values), noisy=values, i=i, q=q,
                   sat=sat, snr_db=None, seed=seed, scale=scale)
