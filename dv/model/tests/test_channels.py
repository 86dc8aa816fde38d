import numpy as np

from swrmodel import channels


def same_channel(first, second):
    arrays = ("bins", "i", "q", "sat", "clean", "noisy")
    fields = ("seed", "cfo_hz", "cfo_ppm", "scale", "coarse", "toff", "rx_phase")
    return (all(np.array_equal(getattr(first, name), getattr(second, name)) for name in arrays)
            and all(getattr(first, name) == getattr(second, name) for name in fields)
            and first.paths == second.paths)


def test_accuracy_set_is_repeatable():
    first = channels.accuracy_channel(1000)
    second = channels.accuracy_channel(1000)
    assert same_channel(first, second)


def test_accuracy_set_ignores_draw_order():
    for chains in (4, 2):
        seeds = list(channels.TARGET_SEEDS)
        forward = channels.accuracy_set(seeds, chains=chains)

        # build it again backwards, with unrelated draws between the channels
        noise = np.random.default_rng(99)
        np.random.seed(7)
        backward = {}
        for seed in reversed(seeds):
            noise.normal(size=int(noise.integers(1, 50)))
            np.random.uniform(size=3)
            backward[seed] = channels.accuracy_channel(seed, chains=chains)
        for channel in forward:
            assert same_channel(channel, backward[channel.seed]), f"seed {channel.seed}"
        rebuilt = [backward[seed] for seed in seeds]
        assert channels.fingerprint(rebuilt) == channels.fingerprint(forward)


# SHA-256 of the target set of the whole class, per chain count
TARGET_FINGERPRINTS = {
    4: "f64d4f8ec28e18cf4d2a7fa31eda89d2cc003694bd07b0856dbec8c40da6e4d3",
    2: "8e06fb39db2d9c0ee95e6adc919c5caced7cf5dfe849f8f233d5d6543f5514cb",
}


def test_target_set_is_the_recorded_one():
    for chains, fingerprint in TARGET_FINGERPRINTS.items():
        channel_list = channels.accuracy_set(channels.TARGET_SEEDS, chains=chains)
        assert channels.fingerprint(channel_list) == fingerprint, f"{chains} chains"


def test_accuracy_set_carries_rx_offsets():
    offsets = set()
    for channel in channels.accuracy_set(channels.TARGET_SEEDS):
        assert channels.ACCURACY_COARSE[0] <= channel.coarse < channels.ACCURACY_COARSE[1]
        assert channels.ACCURACY_TOFF[0] <= channel.toff < channels.ACCURACY_TOFF[1]
        assert 0 <= channel.rx_phase < channels.PHASE_SPAN_PS
        offsets.add((channel.coarse, channel.toff, channel.rx_phase))
    assert len(offsets) == len(channels.TARGET_SEEDS)


def test_fingerprint_sees_an_offset():
    channel_list = channels.accuracy_set(channels.TARGET_SEEDS[:3])
    before = channels.fingerprint(channel_list)
    channel_list[2].toff += 1
    assert channels.fingerprint(channel_list) != before


def test_accuracy_set_follows_recipe():
    for seed in channels.TARGET_SEEDS:
        channel = channels.accuracy_channel(seed)
        assert channel.i.shape == (4, 996)
        assert channel.bins[0] == -500 and channel.bins[-1] == 500
        assert not set(range(-2, 3)) & set(channel.bins.tolist())
        delays = [path.delay for path in channel.paths[0]]
        assert 16.0 <= delays[0] < 32.0
        assert 2 <= len(delays) <= 6
        excess_ns = (np.array(delays[1:]) - delays[0]) * 12.5
        assert np.all((excess_ns >= 10.0) & (excess_ns <= 200.0))

        # one echo at 1, the others 0.2 to 1, the direct path 0 to 6 dB below
        amplitudes = np.array([abs(p.gain) for p in channel.paths[0]])
        echoes = amplitudes[1:]
        assert np.isclose(echoes.max(), 1.0)
        assert np.all((echoes >= 0.2 - 1e-12) & (echoes <= 1.0 + 1e-12))
        assert -6.0 - 1e-9 <= 20 * np.log10(amplitudes[0]) <= 1e-9

        # same delays and powers on every chain, each with its own phases
        for chain in range(1, 4):
            assert [p.delay for p in channel.paths[chain]] == delays
            assert np.allclose([abs(p.gain) for p in channel.paths[chain]], amplitudes)
            phases = [np.angle(p.gain) for p in channel.paths[chain]]
            assert not np.allclose(phases, [np.angle(p.gain) for p in channel.paths[0]])
        assert abs(channel.cfo_ppm) <= 20.0
        assert not channel.sat.any()
        assert channel.first_path_delay == delays[0]


def test_accuracy_set_spans_the_class():
    direct_db = []
    counts = set()
    for seed in channels.DEVELOPMENT_SEEDS:
        paths = channels.accuracy_channel(seed).paths[0]
        direct_db.append(20 * np.log10(abs(paths[0].gain)))
        counts.add(len(paths) - 1)
    assert counts == {1, 2, 3, 4, 5}
    assert min(direct_db) < -5.5 and max(direct_db) > -0.5


def test_snr_is_25_db():
    ratios = []
    for seed in range(20):
        channel = channels.accuracy_channel(seed)
        noise = channel.noisy - channel.clean
        ratios.append(np.mean(np.abs(channel.clean) ** 2) /
                      np.mean(np.abs(noise) ** 2))
    assert abs(10 * np.log10(np.mean(ratios)) - 25.0) < 0.3


def test_single_path_peaks_at_its_delay():
    channel = channels.single_path(5.0, n_fft=256, bw_mhz=20)
    cir = np.fft.ifft(channel.spectrum(0))
    assert int(np.argmax(np.abs(cir))) == 5


def test_wrapped_path_lands_at_the_end():
    channel = channels.single_path(-3.0, n_fft=64, bw_mhz=20)
    cir = np.fft.ifft(channel.spectrum(0))
    assert int(np.argmax(np.abs(cir))) == 61


def test_saturation_is_flagged():
    channel = channels.single_path(4.0, peak_dbfs=6.0)
    assert channel.sat.any()
    assert channel.i.max() <= channels.TONE_MAX
    assert channel.i.min() >= channels.TONE_MIN


def test_paths_may_differ_between_chains():
    rng = np.random.default_rng(7)
    channel = channels.random_channel(rng, 2048, 160, 4, same_paths=False)
    assert channel.i.shape[0] == 4
    delays = {round(chain[0].delay, 6) for chain in channel.paths}
    assert len(delays) > 1


def test_noise_only_has_no_path():
    channel = channels.noise_only(chains=2)
    assert channel.first_path_delay is None
