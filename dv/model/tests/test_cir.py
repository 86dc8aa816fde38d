from swrmodel import cir

RX_CAL = [0] * 16


def chain(powers, log2n=6, **kwargs):
    """Samples whose powers are exactly the given values (re only)"""
    samples = []
    for power in powers:
        # re^2 rounded by 2^11 gives back power for re = sqrt(power * 2^11)
        re = int(round((power * 2048) ** 0.5))
        samples.append((re, 0))
    return cir.summarize(samples, log2n, kwargs.pop("tail_start", 32),
                         kwargs.pop("tail_log2len", 4), **kwargs)


def test_sample_power_rounds_and_saturates():
    assert cir.sample_power(0, 0) == 0
    assert cir.sample_power(32, 0) == 1  # 1024 + 1024 >> 11
    assert cir.sample_power(31, 0) == 0
    assert cir.sample_power(-(1 << 17), -(1 << 17)) == (1 << 24) - 1
    assert cir.sample_power((1 << 17) - 1, -(1 << 17)) == ((((1 << 17) - 1) ** 2 + (1 << 34) + 1024) >> 11)


def test_log8():
    assert cir.log8(0) == 0
    assert cir.log8(1) == 0
    assert cir.log8(2) == 8
    assert cir.log8(3) == 12
    assert cir.log8((1 << 24) - 1) == 191


def test_summary_peak_blocks_and_noise():
    powers = [4] * 64
    powers[10] = 900
    powers[20] = 900
    summary = chain(powers)
    assert summary.peak_pwr == summary.power[10]
    assert summary.peak_idx == 10
    assert summary.block_max[10] == summary.power[10]
    # tail of 16 samples from 32, all equal power p: noise = p * 16
    assert summary.noise_pwr == summary.power[40] * 16


def test_noise_window_wraps():
    powers = list(range(1, 65))
    samples = [(int(round((p * 2048) ** 0.5)), 0) for p in powers]
    summary = cir.summarize(samples, 6, 60, 3)
    expected = sum(summary.power[(60 + m) % 64] for m in range(8)) * 16 // 8
    assert summary.noise_pwr == expected
    long_window = cir.summarize(samples, 6, 5, 11)
    assert long_window.noise_pwr == sum(long_window.power) * 16 // 64


def test_detect_simple_path():
    powers = [1] * 64
    powers[5:9] = [50, 400, 300, 20]
    powers[12] = 1000
    summary = chain(powers, tail_start=32, tail_log2len=4)
    found = cir.detect_chain(summary, noise_k=2560, peak_f=655, window=32,
                             precursor=8, min_snr=0, rx_cal=RX_CAL)
    threshold = max(summary.noise_pwr * 2560 >> 12, summary.peak_pwr * 655 >> 16)
    assert found.threshold == threshold
    assert found.found and found.credible
    assert found.cross_delay == 5
    assert found.peak_delay == 6
    assert found.fp_pwr == summary.power[6]
    assert found.los_spacing == 31 - (6 - (12 - 31))
    assert not found.wrapped


def test_detect_wrapped_path():
    powers = [1] * 64
    powers[62] = 500
    powers[63] = 600
    powers[1] = 1000
    summary = chain(powers, tail_start=16, tail_log2len=4)
    found = cir.detect_chain(summary, 2560, 655, 16, 8, 0, RX_CAL)
    assert found.wrapped
    assert found.cross_delay == -2
    assert found.peak_delay == -1


def test_local_peak_stops_after_16():
    powers = [1] * 64
    for index in range(40, 60):
        powers[index] = 100 + 10 * index
    summary = chain(powers, tail_start=0, tail_log2len=4)
    found = cir.detect_chain(summary, 2560, 655, 64, 0, 0, RX_CAL)
    assert found.peak_delay - found.cross_delay == 15


def test_combining_prefers_earliest_calibrated_and_first_on_tie():
    powers = [1] * 64
    powers[10] = 1000
    a = chain(powers, chain=0, last_chain=False, bw=2)
    b = chain(powers, chain=1, last_chain=True, bw=2)
    cfg = dict(noise_k=2560, peak_f=655, window=32, precursor=8, min_snr=0)
    tie = cir.detect_measurement([a, b], cfg, RX_CAL)
    assert tie.credible and tie.chain == 0
    cal = [0] * 16
    cal[4 * 1 + 2] = 1  # chain 1 one ps earlier
    later = cir.detect_measurement([a, b], cfg, cal)
    assert later.chain == 1


def test_saturated_chain_is_not_credible():
    powers = [1] * 64
    powers[10] = 1000
    only = chain(powers, sat=True)
    result = cir.detect_measurement([only], dict(noise_k=0, peak_f=655, window=32,
                                                 precursor=8, min_snr=0), RX_CAL)
    assert not result.credible and result.no_credible and result.sat


def test_all_zero_chain_has_no_crossing():
    summary = chain([0] * 64, tail_start=32, tail_log2len=4)
    assert summary.peak_pwr == 0 and summary.noise_pwr == 0
    found = cir.detect_chain(summary, 0, 8231, 64, 16, 0, RX_CAL)
    assert found.threshold == 1
    assert not found.found and not found.credible
    result = cir.detect_measurement([summary], dict(noise_k=4096, peak_f=8231, window=64,
                                                    precursor=16, min_snr=0), RX_CAL)
    assert not result.credible and result.no_credible


def test_threshold_of_one_still_crosses_a_power_of_one():
    powers = [0] * 64
    powers[20] = 1
    summary = chain(powers, tail_start=32, tail_log2len=4)
    found = cir.detect_chain(summary, 0, 8231, 64, 16, 0, RX_CAL)
    assert found.threshold == 1
    assert found.found and found.cross_delay == 20
    assert found.snr == 0 and found.credible


def test_floor_under_one_lsb_is_taken_as_one():
    powers = [0] * 64
    powers[36] = 1
    powers[20] = 40
    summary = chain(powers, tail_start=32, tail_log2len=4)
    assert summary.noise_pwr == 1
    found = cir.detect_chain(summary, 4096, 0, 64, 16, 27, RX_CAL)
    assert found.threshold == 16 and found.cross_delay == 20
    # 40 over a floor of 1 LSB: L8(40) = 42
    assert found.snr == 42 and found.credible
    assert found.prepath_threshold == (16 * cir.integ.DetectorChecks().prepath_k) >> 12


def test_power_of_one_over_a_zero_floor_is_not_credible():
    # noise alone whose words round to 0 and 1, at the reset factors and a min_snr of 27
    powers = [0] * 64
    for index in (3, 17, 45):
        powers[index] = 1
    summary = chain(powers, tail_start=4, tail_log2len=2)
    assert summary.noise_pwr == 0
    for noise_k in (0x1000, 0):
        found = cir.detect_chain(summary, noise_k, 0x2027, 64, 64, 0x1B, RX_CAL)
        assert not found.credible, f"noise_k {noise_k}: snr {found.snr}"


def test_first_path_under_eleven_lsb_is_never_credible():
    for power in range(1, 12):
        powers = [0] * 64
        powers[20] = power
        summary = chain(powers, tail_start=32, tail_log2len=4)
        found = cir.detect_chain(summary, 0, 0, 64, 16, 27, RX_CAL)
        assert found.found and found.credible == (power >= 11), f"power {power}, snr {found.snr}"


def test_first_path_under_64_lsb_is_not_credible_at_reset():
    det = cir.RESET_DETECTOR
    for power in (16, 40, 63, 64, 90):
        powers = [0] * 64
        powers[20] = power
        summary = chain(powers, tail_start=32, tail_log2len=4)
        found = cir.detect_chain(summary, det["noise_k"], det["peak_f"], det["window"],
                                 det["precursor"], det["min_snr"], RX_CAL)
        assert found.found and found.credible == (power >= 64), f"power {power}, snr {found.snr}"
