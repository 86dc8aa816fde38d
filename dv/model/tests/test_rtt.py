from swrmodel import rtt


def test_rtt_without_offset():
    assert rtt.rtt_ps(100, 1000, 1500, 2100, 0, 0) == 1500


def test_rtt_across_wrap():
    top = 1 << 48
    assert rtt.rtt_ps(top - 50, top - 10, 490, 1950, 0, 0) == 1500


def test_rtt_clock_ratio():
    recip = rtt.carrier_recip(5e9)
    # 20 ppm over a 1 us turnaround is 20 ps
    value = rtt.rtt_ps(0, 0, 1_000_000, 1_000_000 + 3000, 100_000, recip)
    assert value == 3000 - 20


def test_average_trims_and_invalidates():
    summary = rtt.average([10, 12, 11, 100, -50, 11, 12], 64)
    assert summary.valid and summary.n_used == 5
    assert summary.minimum == 10 and summary.mean == 11
    assert not rtt.average([5], 0).valid
    assert not rtt.average([1, 2, 3], 100).valid
