from swrmodel import timebase as tb


def test_counter_rate_from_reset():
    line = tb.Timeline(10)
    assert line.at(10) == (0, 0)
    # the step reaches the addend one edge later and the time one more
    assert line.at(11)[0] == 0
    assert line.at(12)[0] == 0x930
    time, _ = line.at(10 + 42_500 + 1)
    assert abs(time - 100_000_000) <= 2


def test_carry_arrives_one_cycle_late():
    counter = tb.Counter()
    for _ in range(3):
        counter.edge(1, 1 << 31)
    assert counter.time == 1 and counter.fraction == 0 and counter.carry == 1
    counter.edge(1, 1 << 31)
    assert counter.time == 3 and counter.carry == 0
    counter.edge(1, 1 << 31)
    assert counter.time == 4


def test_load_lands_three_edges_later_and_steps_epoch():
    line = tb.Timeline(0, incr_int=1000, incr_frac=0)
    line.load(50, (1 << 48) - 1500)
    before, epoch = line.at(52)
    assert epoch == 0 and before == 51 * 1000
    assert line.at(53) == ((1 << 48) - 1500, 1)
    assert line.at(54)[0] == (1 << 48) - 500
    assert line.at(55)[0] == 500


def test_trim_moves_time_once():
    line = tb.Timeline(0, incr_int=1000, incr_frac=0)
    line.trim(20, -300)
    base = line.at(22)[0]
    assert base == 21 * 1000
    assert line.at(23) == (base + 1000 - 300, 1)
    assert line.at(24)[0] == base + 2000 - 300


def test_trim_and_load_together_step_once():
    line = tb.Timeline(0, incr_int=1000, incr_frac=0)
    line.trim(20, 77)
    line.load(20, 5)
    assert line.at(23) == (5, 1)
    assert line.at(24)[0] == 1005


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
