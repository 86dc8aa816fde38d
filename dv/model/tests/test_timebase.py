from swrmodel import timebase as tb


def test_counter_fraction_carries():
    counter = tb.Counter(*tb.increment_for_clock(425e6))
    assert counter.incr_int == 2352
    counter.tick(425)
    assert abs(counter.value - 1_000_000) <= 1


def test_counter_wraps_at_48_bits():
    counter = tb.Counter(1000, 0)
    counter.load((1 << 48) - 500)
    counter.tick()
    assert counter.value == 500


def test_load_and_trim_step_epoch():
    counter = tb.Counter(1, 0)
    counter.load(5)
    counter.trim_phase(-3)
    assert counter.epoch == 2 and counter.value == 2


def test_toa_wraps_and_subtracts_calibration():
    stamp = (1 << 48) - 100
    # coarse 2 samples at 80 MHz and a fraction of half a sample
    value = tb.toa(stamp, 20, 2, 512, 2, 30)
    assert value == (stamp + 20 + 2 * 12500 + 6250 - 30) % (1 << 48)


def test_tod():
    assert tb.tod((1 << 48) - 1, 2, -1) == 0


def test_diff_is_signed_modulo():
    assert tb.ts_diff(5, (1 << 48) - 5) == 10
    assert tb.ts_diff((1 << 48) - 5, 5) == -10


def test_frame_table_checks_full_tag():
    table = tb.FrameTable()
    table.event(0, 0x13, 100, 0)
    assert table.lookup(0x13) is not None
    assert table.lookup(0x03) is None
    table.event(0, 0x23, 200, 0)
    assert table.lookup(0x13) is None
