import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))
from swrmodel import accuracy, channels, cir, measure, rtt
from swrmodel import exchange as ex
from swrmodel import integrity as integ

RX_CAL = [0] * 16
NOISE = 16  # sample power of the flat floor, noise_pwr = 256 over a 16-sample tail
OFF = integ.DetectorChecks(lead_en=False, spread_en=False, prepath_en=False)


def flat_chain(log2n, level=NOISE, paths=(), chain=0, tail_start=None, tail_log2len=4):
    """Samples with the given powers: a flat floor and (index, power) paths"""
    n = 1 << log2n
    powers = [level] * n
    for index, power in paths:
        powers[index % n] = power
    samples = [(int(round((p * 2048) ** 0.5)), 0) for p in powers]
    if tail_start is None:
        tail_start = n // 2
    return cir.summarize(samples, log2n, tail_start, tail_log2len, chain=chain)


def detect(summary, checks, window=64, precursor=16, min_snr=0, noise_k=4096, peak_f=8231,
           rx_cal=RX_CAL):
    return cir.detect_chain(summary, noise_k, peak_f, window, precursor, min_snr, rx_cal, checks)


# Pre-path blocks

def test_blocks_round_span_and_guard_outward():
    # 1024 points, 16 samples a block: guard reaches into block 30, span's far end in block 26
    assert cir.prepath_blocks(500, 10, 8, 64) == [29, 28, 27, 26]


def test_blocks_b3_leading_edge_left_out():
    # direct path at 2.4 samples, crossing at 1 or 2, guard 4: block 63 holds the leading edge
    for crossing in (1, 2):
        assert cir.prepath_blocks(crossing, 10, 4, 64) == [62, 61, 60, 59]


def test_blocks_at_most_eight():
    assert cir.prepath_blocks(40, 6, 2, 30) == list(range(37, 29, -1))
    assert cir.prepath_blocks(1500, 11, 8, 1000) == [45, 44, 43, 42, 41, 40, 39, 38]


def test_blocks_wrap_at_64_points():
    assert cir.prepath_blocks(3, 6, 2, 10) == [0, 63, 62, 61, 60, 59, 58, 57]


def test_blocks_wrap_at_2048_points():
    # 32 samples a block: the guard stays in block 0, which is the first path's own
    assert cir.prepath_blocks(20, 11, 8, 64) == [63, 62]
    assert cir.prepath_blocks(40, 11, 8, 200) == [0, 63, 62, 61, 60, 59, 58]


def test_blocks_stop_short_of_the_first_path():
    # a guard of nearly the whole CIR puts its block just after the first path's own
    assert cir.prepath_blocks(10, 6, 60, 20) == [13, 12, 11]


def test_blocks_none_when_span_is_inside_the_guard_block():
    assert cir.prepath_blocks(500, 10, 8, 0) == []


def test_blocks_of_a_span_as_long_as_the_cir():
    # guard plus span is cut to N - 1, so a span of N still reads the 8 blocks behind the guard
    assert cir.prepath_blocks(10, 6, 8, 64) == [1, 0, 63, 62, 61, 60, 59, 58]
    assert cir.prepath_blocks(1500, 11, 8, 2048 - 8) == [45, 44, 43, 42, 41, 40, 39, 38]
    assert cir.prepath_blocks(20, 11, 8, 2047) == [63, 62, 61, 60, 59, 58, 57, 56]
    # a guard of the whole CIR leaves nothing to read
    assert cir.prepath_blocks(10, 6, 64, 16) == []


# Check 3

def test_prepath_fires_strictly_above_threshold():
    checks = integ.DetectorChecks(prepath_span=16, prepath_guard=8, prepath_k=64 * 256)
    base = flat_chain(6, paths=[(30, 400000)])
    threshold = cir.prepath_threshold(base.noise_pwr, checks.prepath_k)
    assert threshold == NOISE * 64

    # equal to the threshold: clear; one above: set
    at = flat_chain(6, paths=[(30, 400000), (18, threshold)])
    above = flat_chain(6, paths=[(30, 400000), (18, threshold + 1)])
    found = detect(at, checks)
    assert found.cross_index == 30 and found.prepath_max == at.block_max[18]
    assert at.block_max[18] <= threshold and not found.prepath
    assert detect(above, checks).prepath


def test_prepath_ignores_the_guard():
    checks = integ.DetectorChecks(prepath_span=16, prepath_guard=8, prepath_k=64 * 256)
    # 20,000 is far above 64 x the floor and below the peak's threshold
    for index, flagged in ((22, False), (21, True)):
        summary = flat_chain(6, paths=[(30, 400000), (index, 20000)])
        found = detect(summary, checks)
        assert found.cross_index == 30
        assert found.prepath == flagged, f"energy at {index}"


def test_b3_channel_gives_no_flag():
    channel = channels.single_path(2.4, n_fft=1024, bw_mhz=80, chains=1, snr_db=25, seed=3)
    config = accuracy.default_config(channel)
    config.det = dict(accuracy.DETECTOR, prepath_guard=4)
    _, summaries, first = measure.detect(config, [channel.beats(0)], 0, 2)
    chain = first.chains[0]
    assert chain.cross_index in (1, 2, 3)
    # the leading edge in block 63 is far above the threshold, but it is not read
    assert summaries[0].block_max[63] > chain.prepath_threshold
    assert 63 not in chain.prepath_blocks
    assert first.integrity == 0


# Check 1

def test_lead_counts_window_positions():
    checks = integ.DetectorChecks(lead_span=24, prepath_en=False)
    # peak at 50, window 64 from index 51 - 64 = -13, so position 63 is the peak
    for crossing, flagged in ((50 - 24, False), (50 - 25, True)):
        summary = flat_chain(6, paths=[(50, 500000), (crossing, 100000)])
        found = detect(summary, checks)
        assert found.lead == 50 - crossing
        first = cir.combine([summary], [found], checks)
        assert bool(first.integrity & integ.LEAD) == flagged


def test_lead_across_the_wrap():
    checks = integ.DetectorChecks(lead_span=24, prepath_en=False)
    summary = flat_chain(6, paths=[(5, 500000), (40, 100000)], tail_start=48)
    found = detect(summary, checks, precursor=32)
    assert found.cross_index == 40 and found.wrapped and found.lead == 29
    assert cir.combine([summary], [found], checks).integrity == integ.LEAD


# Check 2

def spread_case(delays_ps, credible=None, checks=None):
    detections = []
    for chain, delay in enumerate(delays_ps):
        detections.append(cir.ChainDetection(chain, True, True if credible is None else credible[chain],
                                             calibrated_ps=delay))
    summaries = [flat_chain(6, chain=c) for c in range(len(delays_ps))]
    return cir.combine(summaries, detections, checks or integ.DetectorChecks(spread_ps=50000))


def test_spread_of_the_two_earliest_credible_chains():
    assert spread_case([100000, 150000]).integrity == 0
    assert spread_case([100000, 150001]).integrity == integ.SPREAD
    assert spread_case([300000, 100000, 150001, 90000]).integrity == 0
    assert spread_case([300000, 100000, 160000, 400000]).integrity == integ.SPREAD
    # a tie gives no spread, and a chain that is not credible is not counted
    assert spread_case([100000, 100000]).spread_ps == 0
    assert spread_case([0, 100000, 500000], credible=[False, True, True]).integrity == integ.SPREAD
    assert spread_case([0, 100000], credible=[True, False]).integrity == 0


def test_spread_needs_two_credible_chains():
    first = spread_case([100000])
    assert first.spread_ps is None and first.integrity == 0


# Enables and combining

def test_disabled_checks_never_flag():
    summary = flat_chain(6, paths=[(50, 500000), (10, 100000), (2, 50000)])
    flagged = detect(summary, integ.DetectorChecks(lead_span=0, prepath_k=0))
    assert cir.combine([summary], [flagged], integ.DetectorChecks(lead_span=0, prepath_k=0)).integrity
    quiet = detect(summary, OFF)
    assert cir.combine([summary], [quiet], OFF).integrity == 0


def test_no_credible_chain_carries_no_causes():
    summary = flat_chain(6, paths=[(50, 500000), (10, 100000)])
    found = detect(summary, integ.DetectorChecks(lead_span=0), min_snr=255)
    assert not found.credible
    assert cir.combine([summary], [found]).integrity == 0


def test_defaults_follow_the_register_package():
    checks = integ.DetectorChecks()
    assert (checks.lead_en, checks.spread_en, checks.prepath_en) == (True, True, True)
    words = integ.Thresholds.reset_words()
    assert words[integ.REG_CTRL] == 0xF and words[integ.REG_RTT_FLOOR] == 0
    assert words[integ.REG_PREPATH] == checks.prepath_span | checks.prepath_guard << 16
    assert integ.Thresholds.reset_words(full=False)[integ.REG_CTRL] == 0x7


# Check 4

def test_b4_negative_rtt_is_flagged_and_left_out():
    burst = rtt.Burst(3, 7, trim_frac=0, floor_en=True, floor=0)
    t1 = (1 << 48) - 20000
    # t4 - t1 = 50,000 and t3 - t2 = 50,400: the modular RTT would be 2^48 - 400
    assert rtt.rtt_ps(t1, 1000, 51400, (t1 + 50000) % (1 << 48), 0, 0) == -400
    assert burst.exchange(t1, 1000, 51400, (t1 + 50000) % (1 << 48), 0) is None
    assert burst.last_flag
    for value in (1000, 2000):
        assert burst.exchange(0, 0, 0, value, 0) == value and not burst.last_flag
    summary = burst.summary()
    assert summary["n_flagged"] == 1 and summary["n_dropped"] == 1
    assert summary["n_exchanges"] == 3 and summary["n_stored"] == 2
    assert summary["integrity"] == integ.RTT_FLOOR and summary["rtt_min"] == 1000


def test_floor_is_signed_and_strict():
    assert integ.floor_flag(-1, 0)
    assert not integ.floor_flag(0, 0)
    assert integ.floor_flag(4999, 5000) and not integ.floor_flag(5000, 5000)
    assert integ.floor_flag(-1001, 0xFFFFFC18) and not integ.floor_flag(-1000, 0xFFFFFC18)
    assert not integ.floor_flag(-400, 0, enabled=False)


def test_floor_off_keeps_the_value():
    burst = rtt.Burst(3, 7, trim_frac=0)
    assert burst.exchange(0, 0, 500, 100, 0) == -400
    assert burst.summary()["n_flagged"] == 0 and burst.summary()["integrity"] == 0


def test_summary_ors_every_cause_received():
    burst = rtt.Burst(3, 7, floor_en=True, floor=10000)
    burst.exchange(0, 0, 0, 20000, 0, integrity=integ.LEAD)
    burst.exchange(0, 0, 0, 0, 0, stamps_valid=False, integrity=integ.PREPATH)
    burst.exchange(0, 0, 0, 5000, 0)
    summary = burst.summary()
    assert summary["integrity"] == integ.LEAD | integ.PREPATH | integ.RTT_FLOOR
    assert summary["n_flagged"] == 1 and summary["n_dropped"] == 2 and summary["n_stored"] == 1
    # an exchange without valid stamps is answered with the flag clear
    assert not rtt.floor_answer(0, 0, 0, 0, 0, 0, False, True, 10000)


# Records, counters and interrupt

def test_record_fields_sit_where_the_package_puts_them():
    fields = ex.failed_record(4, 9, burst_seq=0x1ABC)
    fields["integrity"] = integ.PREPATH | integ.RTT_FLOOR
    word = ex.XCHG_REC.pack(**fields)
    assert word >> 252 == 0xC and (word >> 240) & 0xFFF == 0xABC
    record = ex.decode(word)
    assert record.integrity == 0xC and record.burst_seq == 0xABC
    summary = ex.SUMMARY_REC.pack(rtype=2, n_flagged=5, integrity=9, burst_seq=0x1ABC)
    assert (summary >> 176) & 0xF == 9 and (summary >> 180) & 0x3F == 5
    assert (summary >> 160) & 0xFFFF == 0x1ABC and summary >> 186 == 0


def test_answers_carry_causes_only_when_done():
    done = ex.Stamp("MEAS_DONE", 1000, integrity=integ.LEAD)
    invalid = ex.Stamp("MEAS_INVALID", 0, integrity=integ.LEAD)
    tx = ex.Stamp("MEAS_TX", 500)
    assert ex.responder_record(1, 2, tx, done)["integrity"] == integ.LEAD
    assert ex.responder_record(1, 2, tx, invalid)["integrity"] == 0
    fields = ex.initiator_record(1, 2, done, tx, (0, 100), floor_flag=True)
    assert fields["integrity"] == integ.LEAD | integ.RTT_FLOOR


def test_counters_count_each_cause_of_each_record():
    host = integ.HostCounters()
    assert not host.accept(0)
    assert host.accept(integ.LEAD | integ.RTT_FLOOR)
    assert host.accept(integ.LEAD)
    assert host.by_name() == dict(INTEG_LEAD=2, INTEG_SPREAD=0, INTEG_PREPATH=0, INTEG_RTT_FLOOR=1)
    assert host.flagged_records == 2
    host.counts[1] = (1 << 32) - 1
    host.accept(integ.SPREAD)
    assert host.counts[1] == 0


def test_flags_come_from_the_chain_that_gives_the_first_path():
    checks = integ.DetectorChecks(prepath_span=16, prepath_guard=8, spread_en=False)
    clean = flat_chain(6, paths=[(30, 400000)], chain=0)
    dirty = flat_chain(6, paths=[(31, 400000), (18, 20000)], chain=1)
    found = [detect(clean, checks), detect(dirty, checks)]
    assert not found[0].prepath and found[1].prepath
    assert cir.combine([clean, dirty], found, checks).integrity == 0
    found = [detect(dirty, checks), detect(clean, checks)]
    found[0].chain, found[1].chain = 0, 1
    found[0].calibrated_ps = found[1].calibrated_ps - 1
    assert cir.combine([dirty, clean], found, checks).integrity == integ.PREPATH
