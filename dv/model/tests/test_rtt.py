from swrmodel import rtt


def test_rtt_without_offset():
    assert rtt.rtt_ps(100, 1000, 1500, 2100, 0, 0) == 1500


def test_rtt_across_wrap():
    top = 1 << 48
    assert rtt.rtt_ps(top - 50, top - 10, 490, 1950, 0, 0) == 1500


def test_carrier_reciprocal_matches_spec_examples():
    assert rtt.carrier_recip(5.18e9) == 1_780_573_752
    assert rtt.carrier_recip(2.412e9) == 3_823_951_922


def test_rtt_clock_ratio():
    recip = rtt.carrier_recip(5e9)
    # 20 ppm over a 1 us turnaround is 20 ps
    value = rtt.rtt_ps(0, 0, 1_000_000, 1_000_000 + 3000, 100_000, recip)
    assert value == 3000 - 20


def test_rtt_correction_rounds_half_up():
    # L x K = 2^62 exactly: a half, rounded up to 1
    assert rtt.rtt_ps(0, 0, 1 << 40, (1 << 40) + 10, 1 << 22, 1) == 10 - 1
    assert rtt.rtt_ps(0, 0, -(1 << 40) % (1 << 48), 10 - (1 << 40), 1 << 22, 1) == 10 - 0


def test_average_trims_and_invalidates():
    summary = rtt.average([10, 12, 11, 100, -50, 11, 12], 64)
    assert summary.valid and summary.n_used == 5
    assert summary.minimum == 10
    assert summary.mean == (56 * 256 + 2) // 5
    assert not rtt.average([5], 0).valid
    assert not rtt.average([1, 2, 3], 100).valid


def test_mean_rounds_half_away_from_zero_and_variance_saturates():
    assert rtt.average([-1, -2], 0).mean == -384
    assert rtt.average([1, 2], 0).variance == 0
    assert rtt.average([0, 1 << 30], 0).variance == (1 << 48) - 1


def test_burst_counts_drops_and_summary():
    burst = rtt.Burst(4, 2, trim_frac=0)
    burst.exchange(0, 0, 0, 1000, 0)
    burst.exchange(0, 0, 0, 3000, 0)
    burst.exchange(0, 0, 0, 0, 0, stamps_valid=False)
    burst.exchange(0, 0, 0, (1 << 23), 0)
    fields = burst.summary()
    assert (fields["n_exchanges"], fields["n_dropped"], fields["n_stored"]) == (4, 2, 2)
    assert fields["status"] == 0 and fields["rtt_mean"] == 2000 * 256
    assert fields["variance"] == 1_000_000 and fields["rtt_min"] == 1000
    assert burst.summary(aborted=True)["status"] == 2


def test_largest_stored_rtt():
    burst = rtt.Burst(1, 1)
    assert burst.exchange(0, 0, 0, (1 << 23) - 1, 0) == (1 << 23) - 1
    assert burst.exchange(0, 0, 0, (1 << 48) - (1 << 23), 0) == -(1 << 23)
    assert burst.exchange(0, 0, 0, (1 << 48) - (1 << 23) - 1, 0) is None
