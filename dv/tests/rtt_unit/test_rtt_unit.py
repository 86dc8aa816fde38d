"""Directed and random tests of the RTT and burst averaging unit."""
import random

import cocotb
from cocotb.triggers import FallingEdge

import rtt_ref
from rtt_env import MASK48, OUT_NEXT, OUT_RETRY, Exchange, RttEnv, short
from swrmodel import rtt as model_rtt

CARRIERS = [2.412e9, 2.462e9, 5.18e9, 5.5e9, 5.975e9, 6.115e9, 7.115e9]
SPEED_OF_LIGHT = 299792458.0


async def setup(dut, trim_frac=0, recip=0, floor_en=0, floor=0, **kwargs):
    env = RttEnv(dut, seed=cocotb.RANDOM_SEED, **kwargs)
    await env.start(trim_frac=trim_frac, recip=recip, floor_en=floor_en, floor=floor)
    return env


def plain(session, slot, value, stamps_valid=1, integrity=0):
    """Exchange whose RTT is exactly value (no turnaround, no offset)"""
    return Exchange(session, slot, t1=0, t2=0, t3=0, t4=value & MASK48, stamps_valid=stamps_valid,
                    integrity=integrity)


async def start_burst(env, session, gen=0, seq=1, exchanges=32, outcome=True):
    """Claim, open, and give the local outcome that every burst's first exchange gives"""
    ready, slot = await env.claim()
    assert ready, "claim refused with a slot free"
    await env.open(session, slot, gen=gen, seq=seq, exchanges=exchanges)
    if outcome:
        await env.outcome(session, OUT_NEXT, gen=gen)
    return slot


def check_summary(env, record, values, session, seq=1, exchanges=None, dropped=0, flagged=0,
                  integrity=0):
    expected = rtt_ref.summary(values, env.trim_frac)
    if exchanges is None:
        exchanges = len(values) + dropped
    seen = {key: record[key] for key in expected}
    assert seen == expected, f"summary {short(record)} expected {expected}"
    assert record["session"] == session and record["burst_seq"] == seq
    assert record["n_exchanges"] == exchanges and record["n_dropped"] == dropped, short(record)
    assert record["n_flagged"] == flagged and record["integrity"] == integrity, short(record)
    assert record["rtype"] == 2 and record["reserved"] == 0

    # The verifier's model gives the same statistics
    model = model_rtt.average(values, env.trim_frac)
    assert model.valid == (record["status"] == rtt_ref.SST_VALID)
    assert model.n_used == record["n_used"]
    if model.valid:
        assert (model.mean, model.minimum, model.variance) == \
            (record["rtt_mean"], record["rtt_min"], record["variance"])


def find(env, session, seq=1):
    hits = [r for r in env.summaries if r["session"] == session and r["burst_seq"] == seq]
    assert len(hits) == 1, f"{len(hits)} summaries for session {session} burst {seq}"
    return hits[0]


@cocotb.test()
async def test_claims_eight_and_refuse_ninth(dut):
    """Eight bursts live at once, a ninth claim refused, a freed slot claimed again."""
    env = await setup(dut)
    slots = []
    for _ in range(8):
        ready, slot = await env.claim()
        assert ready
        slots.append(slot)
    assert sorted(slots) == list(range(8)), slots
    env.log.info("eight slots claimed %s", slots)
    ready, _ = await env.claim()
    assert not ready, "ninth claim accepted"

    # A claim whose burst never opened comes back
    await env.free(5)
    ready, slot = await env.claim()
    assert ready and slot == 5
    env.log.info("slot 5 freed and claimed again")

    # Every slot carries a live burst, then all end
    for index, slot in enumerate(slots):
        await env.open(20 + index, slot, seq=index + 1)
        await env.outcome(20 + index, OUT_NEXT)
    values = {}
    for index, slot in enumerate(slots):
        values[index] = [300000 + 10 * index + k for k in range(3)]
        for value in values[index]:
            env.send(plain(20 + index, slot, value))
    await env.drain_exchanges()
    ready, _ = await env.claim()
    assert not ready
    for index in range(8):
        await env.burst_end(20 + index)
    await env.wait_summaries(8)
    for index in range(8):
        check_summary(env, find(env, 20 + index, index + 1), values[index], 20 + index, index + 1)
    # The event pulses in the cycle after the summary is accepted, and is counted after it
    await FallingEdge(dut.clk)
    assert int(dut.cnt_bursts.value) == 8
    for _ in range(8):
        ready, _ = await env.claim()
        assert ready
    env.log.info("all eight slots free again after their summaries")


def random_exchange(rng, session, slot, recip, carrier, wrap=False, full_cfo=False, cfo=None):
    """Random stamps with an RTT in range, often across the 48-bit wrap"""
    if cfo is None and full_cfo:
        cfo = rng.choice([-(1 << 23), (1 << 23) - 1, rng.randrange(-(1 << 23), 1 << 23)])
    elif cfo is None:
        ppm = rng.uniform(-20.0, 20.0)
        cfo = int(round(carrier * ppm * 1e-6))
    local = rng.randrange(0, 1 << 44)
    target = rng.randrange(-(1 << 22), 1 << 22)
    peer = local + target + (local * cfo) // int(carrier)
    if wrap:
        t1 = (1 << 48) - rng.randrange(1, 1 << 20)
        t2 = (1 << 48) - rng.randrange(1, 1 << 20)
    else:
        t1 = rng.randrange(1 << 48)
        t2 = rng.randrange(1 << 48)
    return Exchange(session, slot, t1=t1, t2=t2, t3=t2 + local, t4=t1 + peer, cfo=cfo)


def expected_rtt(exchange, recip):
    return rtt_ref.rtt(*exchange.t, exchange.cfo, recip)


@cocotb.test()
async def test_rtt_bit_exact(dut):
    """RTT bit for bit across the wrap, at +-20 ppm of both signs and at full-scale CFO."""
    rng = random.Random(cocotb.RANDOM_SEED + 11)
    env = await setup(dut)
    checked = 0
    for burst in range(24):
        carrier = rng.choice(CARRIERS)
        recip = rtt_ref.recip_for(carrier)
        env.set_config(recip=recip)
        session = rng.randrange(256)
        slot = await start_burst(env, session, seq=burst + 1)
        pair = [random_exchange(rng, session, slot, recip, carrier, wrap=(burst % 3 == 0),
                                full_cfo=(burst % 8 == 7))]
        opposite = min(-pair[0].cfo, (1 << 23) - 1) if burst % 2 else None
        pair.append(random_exchange(rng, session, slot, recip, carrier, wrap=(burst % 3 == 0),
                                    full_cfo=(burst % 8 == 7), cfo=opposite))
        for exchange in pair:
            env.send(exchange)
        await env.drain_exchanges()
        await env.burst_end(session)
        await env.wait_summaries(burst + 1)
        values = [expected_rtt(e, recip) for e in pair]
        assert all(rtt_ref.stored(v) for v in values), values
        check_summary(env, env.summaries[-1], values, session, burst + 1)

        # The verifier's model agrees
        for exchange, value in zip(pair, values):
            assert model_rtt.rtt_ps(*exchange.t, exchange.cfo, recip) == value
        checked += 2
    env.log.info("%d RTT values matched the reference bit for bit", checked)


def true_exchange(rng, session, slot, carrier, peer_ppm, local_ppm, distance_m, turn_ps,
                  near_wrap):
    """Stamps of one exchange on two free-running clocks"""
    tof = distance_m / SPEED_OF_LIGHT * 1e12
    start = rng.uniform(0, 1e9)
    peer_offset = ((1 << 48) - rng.uniform(1e6, 3e8)) if near_wrap else rng.uniform(0, 1e14)
    local_offset = ((1 << 48) - rng.uniform(1e6, 3e8)) if near_wrap else rng.uniform(0, 1e14)

    def peer_clock(time):
        return int(round(peer_offset + time * (1 + peer_ppm * 1e-6))) & MASK48

    def local_clock(time):
        return int(round(local_offset + time * (1 + local_ppm * 1e-6))) & MASK48

    t1 = peer_clock(start)
    t2 = local_clock(start + tof)
    t3 = local_clock(start + tof + turn_ps)
    t4 = peer_clock(start + 2 * tof + turn_ps)
    cfo = int(round(carrier * (1 + peer_ppm * 1e-6) - carrier * (1 + local_ppm * 1e-6)))
    return Exchange(session, slot, t1=t1, t2=t2, t3=t3, t4=t4, cfo=cfo), 2 * tof


@cocotb.test()
async def test_rtt_true_distance(dut):
    """RTT against the true flight time with clock offsets of both signs."""
    rng = random.Random(cocotb.RANDOM_SEED + 23)
    carrier = 5.18e9
    recip = rtt_ref.recip_for(carrier)
    env = await setup(dut, recip=recip)
    cases = [(18.0, -15.0), (-19.5, 12.0), (20.0, 0.0), (0.0, -20.0), (-7.0, -19.0), (16.0, 19.5)]
    worst = 0.0
    for index, (peer_ppm, local_ppm) in enumerate(cases):
        session = 40 + index
        slot = await start_burst(env, session, seq=index + 1)
        truths = []
        exchanges = []
        for k in range(2):
            distance = rng.uniform(1.0, 150.0)
            turn = rng.uniform(16e6, 1e9)
            exchange, truth = true_exchange(rng, session, slot, carrier, peer_ppm, local_ppm,
                                            distance, turn, near_wrap=(k == 1))
            exchanges.append(exchange)
            truths.append(truth)
            env.send(exchange)
        await env.drain_exchanges()
        await env.burst_end(session)
        await env.wait_summaries(index + 1)
        record = env.summaries[-1]
        values = [expected_rtt(e, recip) for e in exchanges]
        check_summary(env, record, values, session, index + 1)
        for exchange, value, truth in zip(exchanges, values, truths):
            # The RTT is counted in the peer's clock, so it carries that clock's own rate error
            error = value - truth
            limit = 3.0 + truth * abs(peer_ppm) * 1e-6
            uncorrected = rtt_ref.rtt(*exchange.t, exchange.cfo, 0) - truth
            env.log.info("peer %+.1f ppm local %+.1f ppm: RTT error %.2f ps (limit %.2f), "
                         "%.0f ps uncorrected", peer_ppm, local_ppm, error, limit, uncorrected)
            assert abs(error) <= limit, f"RTT off the true flight time by {error} ps"
            assert abs(uncorrected) > 10 * limit or abs(peer_ppm - local_ppm) < 1
            worst = max(worst, abs(error) - truth * abs(peer_ppm) * 1e-6)
    env.log.info("worst RTT error beyond the peer clock's rate %.2f ps", worst)


TRIM_COUNTS = [0, 1, 2, 7, 10, 32]
TRIM_FRACTIONS = [0, 32, 64, 100, 128, 200, 255]


@cocotb.test()
async def test_trim_fractions(dut):
    """Bursts of 0, 1, 2, 7, 10 and 32 stored values at several trim fractions."""
    rng = random.Random(cocotb.RANDOM_SEED + 31)
    env = await setup(dut)
    seq = 0
    for fraction in TRIM_FRACTIONS:
        env.set_config(trim_frac=fraction)
        bursts = []
        for count in TRIM_COUNTS:
            seq += 1
            session = rng.randrange(256)
            slot = await start_burst(env, session, seq=seq)
            base = rng.randrange(-(1 << 20), 1 << 22)
            values = [base + rng.randrange(-5000, 5000) for _ in range(count)]
            if count == 10:
                values[3] = base + 1000000
                values[8] = base - 800000
            dropped = 1 if count in (2, 7) else 0
            bursts.append((session, seq, slot, values, dropped))
        for session, _, slot, values, dropped in bursts:
            for value in values:
                env.send(plain(session, slot, value))
            for _ in range(dropped):
                env.send(plain(session, slot, 0, stamps_valid=0))
        await env.drain_exchanges()
        for session, burst_seq, _, _, _ in bursts:
            await env.burst_end(session)
        await env.wait_summaries(seq)
        for session, burst_seq, _, values, dropped in bursts:
            record = find(env, session, burst_seq)
            check_summary(env, record, values, session, burst_seq, dropped=dropped)
        env.log.info("trim fraction %d/256: %d bursts match", fraction, len(bursts))


@cocotb.test()
async def test_limits(dut):
    """Stored range edges, variance saturation and extreme means."""
    env = await setup(dut)
    high = (1 << 23) - 1
    low = -(1 << 23)
    cases = [
        ([high, high - 1, high + 1], 1),
        ([low, low + 3, low - 1], 1),
        ([0, high], 0),
        ([low, high], 0),
        ([low, high, 0], 0),
        ([5, 1 << 31, -(1 << 40), 7], 0),
        ([-3, -4], 0),
        ([-3, -2], 0),
        ([1000 + 2000 * k for k in range(32)], 0),
        ([k * 56000 for k in range(32)], 0),
        ([k * 57000 for k in range(32)], 0),
        ([low + k * 541000 for k in range(32)], 0),
    ]
    for index, (raw, _) in enumerate(cases):
        session = 100 + index
        slot = await start_burst(env, session, seq=index + 1)
        for value in raw:
            env.send(plain(session, slot, value))
        await env.drain_exchanges()
        await env.burst_end(session)
        await env.wait_summaries(index + 1)
        kept = [v for v in raw if rtt_ref.stored(v)]
        record = env.summaries[-1]
        check_summary(env, record, kept, session, index + 1, exchanges=len(raw),
                      dropped=len(raw) - len(kept))
        env.log.info("limit case %d: %s", index, short(record))


@cocotb.test()
async def test_abort_mid_burst(dut):
    """Abort drains the slot until its credits return, then gives an ABORTED summary."""
    env = await setup(dut)
    slot = await start_burst(env, 9, seq=4)
    for value in (1000, 1100, 1200):
        env.send(plain(9, slot, value))
    await env.drain_exchanges()
    await env.abort(9)

    # Aborted exchanges and one complete exchange arrive after the abort
    env.send(plain(9, slot, 0, stamps_valid=0))
    env.send(plain(9, slot, 0, stamps_valid=0))
    env.send(plain(9, slot, 1300))
    await env.drain_exchanges()
    await env.idle(300)
    assert not env.summaries, "aborted summary before the burst's credits came back"
    await env.credit()
    await env.wait_summaries(1)
    record = env.summaries[0]
    assert record["status"] == rtt_ref.SST_ABORTED, short(record)
    assert (record["n_exchanges"], record["n_stored"], record["n_dropped"]) == (6, 3, 3)
    assert record["n_used"] == 0 and record["rtt_mean"] == 0 and record["variance"] == 0
    assert record["burst_seq"] == 4 and record["session"] == 9

    # The slot is gone, so a late exchange is an orphan
    env.send(plain(9, slot, 0, stamps_valid=0))
    await env.drain_exchanges()
    await env.idle(5)
    assert int(dut.cnt_orphans.value) == 1

    # A drain also waits for the credits of a burst that ended normally
    slot_a = await start_burst(env, 1, seq=1)
    slot_b = await start_burst(env, 2, seq=1)
    env.send(plain(1, slot_a, 500))
    env.send(plain(1, slot_a, 700))
    env.send(plain(2, slot_b, 900))
    await env.drain_exchanges()
    await env.burst_end(1, credit_delay=None)
    await env.abort(2)
    await env.wait_summaries(2)
    check_summary(env, find(env, 1), [500, 700], 1)
    await env.credit()
    await env.idle(200)
    assert len(env.summaries) == 2, "drain released with a burst's credits still out"
    await env.credit()
    await env.wait_summaries(3)
    record = find(env, 2)
    assert record["status"] == rtt_ref.SST_ABORTED and record["n_stored"] == 1
    await FallingEdge(dut.clk)
    assert int(dut.cnt_bursts.value) == 3

    # An abort of a session with no live burst changes nothing
    await env.abort(77)
    await env.credit(1)
    slot_c = await start_burst(env, 3, seq=2)
    env.send(plain(3, slot_c, 42))
    env.send(plain(3, slot_c, 44))
    await env.drain_exchanges()
    await env.burst_end(3)
    await env.wait_summaries(4)
    check_summary(env, find(env, 3, 2), [42, 44], 3, 2)


@cocotb.test()
async def test_summary_after_last_exchange(dut):
    """The burst end arrives while the last RTT is still being computed."""
    rng = random.Random(cocotb.RANDOM_SEED + 41)
    carrier = 5.5e9
    recip = rtt_ref.recip_for(carrier)
    env = await setup(dut, trim_frac=32, recip=recip)
    for burst in range(4):
        session = 60 + burst
        slot = await start_burst(env, session, seq=burst + 1)
        exchanges = [random_exchange(rng, session, slot, recip, carrier) for _ in range(5 + burst)]
        for exchange in exchanges:
            env.send(exchange)
        last = exchanges[-1]
        await env.wait_for(lambda: last.taken_cycle is not None, 100000, "last exchange taken")
        await env.burst_end(session)
        assert int(dut.xin_ready.value) == 0, "RTT engine finished before the burst end"
        await env.wait_summaries(burst + 1)
        values = [expected_rtt(e, recip) for e in exchanges]
        check_summary(env, env.summaries[-1], values, session, burst + 1)
        env.log.info("burst %d closed after its last exchange, %s", burst,
                     short(env.summaries[-1]))


@cocotb.test()
async def test_summary_backpressure(dut):
    """Eight bursts end together while the host takes summaries slowly."""
    rng = random.Random(cocotb.RANDOM_SEED + 53)
    env = await setup(dut, trim_frac=40, sum_ready_prob=0.05)
    for round_index in range(2):
        bursts = []
        for index in range(8):
            session = 8 * round_index + index
            slot = await start_burst(env, session, gen=round_index, seq=round_index + 1)
            values = [rng.randrange(-(1 << 23), 1 << 23) >> rng.randrange(24)
                      for _ in range(rng.randrange(0, 12))]
            bursts.append((session, slot, values))
        for step in range(12):
            for session, slot, values in bursts:
                if step < len(values):
                    env.send(plain(session, slot, values[step]))
        await env.drain_exchanges()
        for session, _, _ in bursts:
            await env.burst_end(session, gen=round_index)
        await env.wait_summaries(8 * (round_index + 1), limit=400000)
        for session, _, values in bursts:
            check_summary(env, find(env, session, round_index + 1), values, session,
                          round_index + 1)
        env.log.info("round %d: eight summaries through a slow host", round_index)

    # Held valid with ready low
    env.sum_ready_prob = 0.0
    slot = await start_burst(env, 200, seq=9)
    env.send(plain(200, slot, 11))
    env.send(plain(200, slot, 13))
    await env.drain_exchanges()
    await env.burst_end(200)
    await env.wait_for(lambda: int(dut.sum_valid.value) == 1, 20000, "summary valid")
    held = int(dut.sum_data.value)
    for _ in range(300):
        await FallingEdge(dut.clk)
        assert int(dut.sum_valid.value) == 1 and int(dut.sum_data.value) == held
    env.sum_ready_prob = 1.0
    await env.wait_summaries(17)
    check_summary(env, env.summaries[-1], [11, 13], 200, 9)


@cocotb.test()
async def test_reset_mid_burst(dut):
    """Reset with RTTs and a close in flight, a claim in the first cycle after it."""
    env = await setup(dut, recip=rtt_ref.recip_for(5.18e9))
    slot_a = await start_burst(env, 1)
    slot_b = await start_burst(env, 2)
    for value in range(20):
        env.send(plain(1, slot_a, 1000 + value))
    env.send(plain(2, slot_b, 5))
    env.send(plain(2, slot_b, 6))
    await env.wait_for(lambda: len(env.taken) == 2, 10000, "two exchanges taken")
    await env.wait_for(lambda: len(env.taken) == 22, 20000, "all exchanges taken")
    await env.burst_end(1)
    env.send(plain(2, slot_b, 7))
    await env.idle(40)

    # Reset while burst 1 closes and burst 2 computes; queue a claim for the first cycle after
    env.pulses.append(("first", {"claim_valid": 1}))
    cnt_before = len(env.summaries)
    await env.reset(3)
    await env.wait_for(lambda: "first" in env.pulse_results, 10, "first claim")
    assert env.pulse_results.pop("first") == (1, 0), "claim refused in the first cycle after reset"
    assert int(dut.cnt_bursts.value) == 0 and int(dut.cnt_orphans.value) == 0
    ready, slot = await env.claim()
    assert ready and slot == 1, "the claim in the first cycle after reset was not taken"
    await env.idle(2000)
    assert len(env.summaries) == cnt_before, "a summary of a burst from before the reset"

    # Slot 0 was claimed in the first cycle, slot 1 just now
    await env.open(5, 0, seq=3)
    await env.open(6, 1, seq=4)
    await env.outcome(5, OUT_NEXT)
    await env.outcome(6, OUT_NEXT)
    env.send(plain(5, 0, 77))
    env.send(plain(5, 0, 79))
    env.send(plain(6, 1, -10))
    await env.drain_exchanges()
    await env.burst_end(5)
    await env.burst_end(6)
    await env.wait_summaries(cnt_before + 2)
    check_summary(env, find(env, 5, 3), [77, 79], 5, 3)
    assert find(env, 6, 4)["status"] == rtt_ref.SST_INVALID
    env.log.info("bursts after reset summarized normally")


@cocotb.test()
async def test_orphans_and_counts(dut):
    """Exchanges with no burst known are counted and dropped; retries and other outcomes ignored."""
    env = await setup(dut)
    env.send(plain(3, 2, 100))
    await env.drain_exchanges()
    ready, slot = await env.claim()
    env.send(plain(3, slot, 100))
    await env.drain_exchanges()
    await env.open(3, slot, seq=2)
    await env.open(3, slot, seq=2, retry=1)
    await env.open(4, slot, role=0)
    env.send(plain(4, slot, 100))
    env.send(plain(3, slot, 200))
    env.send(plain(3, slot, 300))
    await env.drain_exchanges()
    await env.outcome(3, OUT_NEXT)
    await env.burst_end(3, gen=1, credit_delay=None)
    await env.idle(200)
    assert not env.summaries, "burst end with another generation closed the burst"
    await env.credit()
    await env.burst_end(3, gen=0)
    await env.wait_summaries(1)
    check_summary(env, env.summaries[0], [200, 300], 3, 2)
    await env.idle(5)
    assert int(dut.cnt_orphans.value) == 3
    assert int(dut.cnt_bursts.value) == 1


@cocotb.test()
async def test_orphan_count_past_low_byte(dut):
    """The orphan counter carries into its upper bits exactly at the low byte's wrap."""
    env = await setup(dut)
    total = 300
    for index in range(total):
        env.send(plain(5, index % 8, 100 + index))
        if index % 50 == 49:
            await env.drain_exchanges()
            env.log.info("%d orphan exchanges sent", index + 1)
    await env.drain_exchanges()
    await env.idle(5)
    assert int(dut.cnt_orphans.value) == total
    assert int(dut.cnt_bursts.value) == 0
    env.log.info("orphan counter at %d past the low byte's wrap", total)


@cocotb.test()
async def test_latency(dut):
    """Cycles per exchange and per close, against the figures in the specification."""
    env = await setup(dut, recip=rtt_ref.recip_for(5.18e9))
    slot = await start_burst(env, 12)
    exchanges = [env.send(plain(12, slot, 4000 + k)) for k in range(32)]
    await env.drain_exchanges()
    gaps = [b.taken_cycle - a.taken_cycle for a, b in zip(exchanges, exchanges[1:])]
    env.log.info("RTT engine: %d to %d cycles per exchange", min(gaps), max(gaps))
    assert max(gaps) <= 115
    await env.idle(150)
    for count in (32, 2):
        start = env.cycle
        await env.burst_end(12 if count == 32 else 13, credit_delay=None)
        await env.wait_summaries(1 if count == 32 else 2)
        cycles = env.summaries[-1]["cycle"] - start
        bound = count + 60 * count + 230
        env.log.info("close of %d values: %d cycles (specified about %d)", count, cycles, bound)
        assert cycles <= bound
        if count == 32:
            slot = await start_burst(env, 13)
            env.send(plain(13, slot, 1))
            env.send(plain(13, slot, 2))
            await env.drain_exchanges()
            await env.idle(150)


async def random_burst(env, rng, index, recip, carrier, trim_frac, expected, floor_en=0, floor=0):
    """One burst from claim to its end or abort, with the matcher's credit rule"""
    session = index
    while True:
        ready, slot = await env.claim()
        if ready:
            break
        await env.idle(rng.randrange(5, 60))
    if rng.random() < 0.15:
        await env.idle(rng.randrange(1, 20))
        await env.free(slot)
        while True:
            ready, slot = await env.claim()
            if ready:
                break
            await env.idle(rng.randrange(5, 60))
    gen = rng.randrange(16)
    await env.open(session, slot, gen=gen, seq=index + 1)
    if rng.random() < 0.1:
        # The burst request fails: no outcome, no exchange, no summary
        await env.idle(rng.randrange(1, 50))
        await env.burst_end(session, gen=gen, credit_delay=rng.randrange(0, 30))
        return
    await env.outcome(session, OUT_NEXT, gen=gen)
    tally = rtt_ref.BurstTally(recip, floor_en, floor)
    count = rng.choice([0, 1, 2, 3, 5, 8, 13, 20, 32])
    sent = []
    for _ in range(count):
        causes = rng.choice([0, 0, 0, 0, 1, 2, 4, 7])
        if rng.random() < 0.1:
            exchange = plain(session, slot, 0, stamps_valid=0)
        elif rng.random() < 0.05:
            exchange = plain(session, slot, rng.choice([1 << 23, -(1 << 23) - 5, 1 << 40]))
        else:
            exchange = random_exchange(rng, session, slot, recip, carrier, wrap=rng.random() < 0.3)
        exchange.integrity = causes
        exchange.expected_flag = tally.add(exchange.t, exchange.cfo, exchange.stamps_valid, causes)
        sent.append(env.send(exchange))
        await env.idle(rng.randrange(0, 80))
    await env.wait_for(lambda: all(e.taken_cycle is not None for e in sent), 100000, "burst taken")

    if rng.random() < 0.25:
        await env.abort(session)
        late = []
        for _ in range(rng.randrange(0, 3)):
            exchange = plain(session, slot, rng.randrange(-2000, 2000),
                             stamps_valid=rng.random() < 0.5, integrity=rng.choice([0, 2]))
            exchange.expected_flag = tally.add(exchange.t, exchange.cfo, exchange.stamps_valid,
                                               exchange.integrity, live=False)
            late.append(env.send(exchange))
        sent += late
        await env.wait_for(lambda: all(e.taken_cycle is not None for e in late), 100000, "late")
        await env.idle(rng.randrange(0, 40))
        expected[(session, index + 1)] = dict(status=rtt_ref.SST_ABORTED, n_stored=len(tally.values),
                                              n_exchanges=tally.exchanges, n_dropped=tally.dropped,
                                              n_flagged=tally.flagged, integrity=tally.integrity())
        await env.credit()
    else:
        await env.burst_end(session, gen=gen, credit_delay=rng.randrange(0, 30))
        reference = rtt_ref.summary(tally.values, trim_frac)
        reference.update(n_exchanges=tally.exchanges, n_dropped=tally.dropped,
                         n_flagged=tally.flagged, integrity=tally.integrity())
        expected[(session, index + 1)] = reference
    env.checked += sent


async def random_traffic(dut, seed_offset, floor_en):
    """Random bursts, claims, frees, aborts and backpressure against the reference"""
    rng = random.Random(cocotb.RANDOM_SEED + seed_offset)
    carrier = 5.975e9
    recip = rtt_ref.recip_for(carrier)
    trim_frac = rng.choice([0, 20, 32, 51, 64])
    floor = rng.randrange(-(1 << 21), 1 << 21) if floor_en else 0
    env = await setup(dut, trim_frac=trim_frac, recip=recip, sum_ready_prob=0.3,
                      floor_en=floor_en, floor=floor)
    env.checked = []
    expected = {}
    tasks = []
    for index in range(40):
        tasks.append(cocotb.start_soon(random_burst(env, rng, index, recip, carrier, trim_frac,
                                                    expected, floor_en, floor)))
        await env.idle(rng.randrange(20, 400))
    for task in tasks:
        await task
    await env.wait_summaries(len(expected), limit=400000)
    await env.wait_answers()
    await env.idle(100)
    assert len(env.summaries) == len(expected)
    for (session, seq), reference in expected.items():
        record = find(env, session, seq)
        for key, value in reference.items():
            assert record[key] == value, f"burst {session}: {key} {record[key]} != {value}"
    env.check_answers()
    for exchange in env.checked:
        assert bool(exchange.flag) == exchange.expected_flag, \
            f"floor flag {exchange.flag} for session {exchange.session}"
    flagged = sum(1 for e in env.checked if e.expected_flag)
    aborted = sum(1 for r in env.summaries if r["status"] == rtt_ref.SST_ABORTED)
    env.log.info("%d random bursts at trim %d/256 matched, %d aborted, %d failed requests",
                 len(expected), trim_frac, aborted, 40 - len(expected))
    env.log.info("%d exchanges answered in order, %d flagged by the floor at %d ps (enable %d)",
                 len(env.checked), flagged, floor, floor_en)
    assert int(dut.cnt_bursts.value) == len(expected) and int(dut.cnt_orphans.value) == 0
    return flagged


@cocotb.test()
async def test_random_traffic(dut):
    """Random bursts, claims, frees, aborts and backpressure against the reference."""
    flagged = await random_traffic(dut, 67, floor_en=0)
    assert flagged == 0


@cocotb.test()
async def test_random_traffic_floor(dut):
    """Random traffic as above with the RTT floor on, so that some exchanges are left out."""
    flagged = await random_traffic(dut, 89, floor_en=1)
    assert flagged > 0, "no exchange fell below the floor"


@cocotb.test()
async def test_failed_burst_request(dut):
    """A burst that ends with no local outcome had its request fail and gets no summary."""
    env = await setup(dut)
    ready, slot = await env.claim()
    await env.open(30, slot, gen=2, seq=5)
    await env.outcome(30, OUT_RETRY, gen=2)
    await env.open(30, slot, gen=2, seq=5, retry=1)
    await env.outcome(30, OUT_NEXT, gen=3)
    await env.burst_end(30, gen=2)
    await env.idle(300)
    assert not env.summaries and int(dut.cnt_bursts.value) == 0
    ready, again = await env.claim()
    assert ready and again == slot, "slot of a failed burst request not freed"
    await env.open(31, again, gen=0, seq=1)
    await env.outcome(31, OUT_NEXT)
    await env.burst_end(31)
    await env.wait_summaries(1)
    record = env.summaries[0]
    assert record["status"] == rtt_ref.SST_INVALID and record["n_exchanges"] == 0
    env.log.info("failed request freed its slot, an empty burst gave %s", short(record))


def check_against_model(record, exchanges, trim_frac, recip, session, seq):
    """Every summary field against the verifier's model fed the same exchanges"""
    burst = model_rtt.Burst(session, seq, trim_frac=trim_frac, recip=recip)
    for exchange in exchanges:
        burst.exchange(*exchange.t, exchange.cfo, stamps_valid=bool(exchange.stamps_valid))
    for key, value in burst.summary().items():
        assert record[key] == value, f"{key}: {record[key]} != model {value} in {short(record)}"


@cocotb.test()
async def test_last_report_last_and_slot_reuse(dut):
    """The burst end follows a last value that needs every move, and the freed slot is claimed at once."""
    rng = random.Random(cocotb.RANDOM_SEED + 71)
    carrier = 5.18e9
    recip = rtt_ref.recip_for(carrier)
    trim_frac = 32
    env = await setup(dut, trim_frac=trim_frac, recip=recip)
    for round_index in range(3):
        session = 90 + round_index
        count = [32, 12, 2][round_index]
        slot = await start_burst(env, session, seq=round_index + 1)

        # Send rising values, then a last one below all of them
        exchanges = []
        for k in range(count - 1):
            exchanges.append(plain(session, slot, 100000 + 1000 * k + rng.randrange(1000)))
        last = random_exchange(rng, session, slot, recip, carrier)
        while expected_rtt(last, recip) >= 100000:
            last = random_exchange(rng, session, slot, recip, carrier)
        exchanges.append(last)
        for exchange in exchanges:
            env.send(exchange)

        # The matcher ends the burst right behind the last transfer
        await env.wait_for(lambda: last.taken_cycle is not None, 100000, "last exchange taken")
        await env.burst_end(session, credit_delay=1)
        assert int(dut.xin_ready.value) == 0, "RTT engine finished before the burst end"
        await env.wait_summaries(2 * round_index + 1)
        closed = env.summaries[-1]
        freed_cycle = closed["cycle"]
        values = [expected_rtt(e, recip) for e in exchanges]
        check_summary(env, closed, values, session, round_index + 1)
        check_against_model(closed, exchanges, trim_frac, recip, session, round_index + 1)

        # Claim the slot in the cycle after the summary and fill it for another session
        ready, again = await env.claim()
        assert ready and again == slot, f"slot {slot} not offered again, got {again}"
        assert env.cycle - freed_cycle <= 3, f"claim {env.cycle - freed_cycle} cycles after the free"
        other = 150 + round_index
        await env.open(other, again, seq=10 + round_index)
        await env.outcome(other, OUT_NEXT)
        fresh = [random_exchange(rng, other, again, recip, carrier) for _ in range(3)]
        for exchange in fresh:
            env.send(exchange)
        await env.drain_exchanges()
        await env.burst_end(other)
        await env.wait_summaries(2 * round_index + 2)
        record = find(env, other, 10 + round_index)
        fresh_values = [expected_rtt(e, recip) for e in fresh]
        check_summary(env, record, fresh_values, other, 10 + round_index)
        check_against_model(record, fresh, trim_frac, recip, other, 10 + round_index)
        env.log.info("burst of %d closed behind its last value, slot %d reused: %s", count, slot,
                     short(record))


@cocotb.test()
async def test_sixteen_back_to_back(dut):
    """Sixteen exchanges complete back to back in an order that moves entries on every insertion."""
    rng = random.Random(cocotb.RANDOM_SEED + 79)
    carrier = 2.412e9
    recip = rtt_ref.recip_for(carrier)
    trim_frac = 51
    env = await setup(dut, trim_frac=trim_frac, recip=recip)
    for round_index in range(2):
        session = 170 + round_index
        slot = await start_burst(env, session, seq=round_index + 1)
        exchanges = [random_exchange(rng, session, slot, recip, carrier) for _ in range(16)]
        exchanges.sort(key=lambda e: -expected_rtt(e, recip) if round_index == 0 else
                       rng.random())
        for exchange in exchanges:
            env.send(exchange)
        await env.drain_exchanges()
        gaps = [b.taken_cycle - a.taken_cycle for a, b in zip(exchanges, exchanges[1:])]
        env.log.info("round %d: %d to %d cycles between exchanges", round_index, min(gaps),
                     max(gaps))
        assert max(gaps) <= 115, "the insertion held up the RTT engine"
        await env.burst_end(session)
        await env.wait_summaries(round_index + 1)
        values = [expected_rtt(e, recip) for e in exchanges]
        record = env.summaries[-1]
        check_summary(env, record, values, session, round_index + 1)
        check_against_model(record, exchanges, trim_frac, recip, session, round_index + 1)
        env.log.info("sixteen exchanges matched the model: %s", short(record))


# Bound on the floor answer after a transfer, with a close product holding the multiplier
ANSWER_MAX = 163


def negative_exchange(session, slot, recip, near_wrap=True):
    """Peer interval 50,000 ps and corrected turnaround 50,400 ps, so R = -400 ps"""
    carrier_ppm = 20e-6
    cfo = int(round(5.18e9 * carrier_ppm))
    t1 = (1 << 48) - 20000 if near_wrap else 123456789
    t2 = (1 << 48) - 7000 if near_wrap else 987654321
    local = 50400
    while rtt_ref.rtt(t1, t2, t2 + local, t1 + 50000, cfo, recip) < -400:
        local -= 1
    return Exchange(session, slot, t1=t1, t2=t2, t3=t2 + local, t4=t1 + 50000, cfo=cfo)


async def run_burst(env, session, seq, exchanges, live=True):
    """Send one burst, end it, and return its summary and the reference tally"""
    slot = await start_burst(env, session, seq=seq)
    tally = rtt_ref.BurstTally(env.recip, env.floor_en, env.floor)
    for exchange in exchanges:
        exchange.slot = slot
        exchange.session = session
        exchange.expected_flag = tally.add(exchange.t, exchange.cfo, exchange.stamps_valid,
                                           exchange.integrity, live=live)
        env.send(exchange)
    await env.wait_answers(limit=20000)
    await env.burst_end(session)
    await env.wait_for(lambda: any(r["session"] == session and r["burst_seq"] == seq
                                   for r in env.summaries), 20000, f"summary of {session}")
    for exchange in exchanges:
        assert bool(exchange.flag) == exchange.expected_flag, \
            f"floor flag {exchange.flag}, reference {exchange.expected_flag}"
    return find(env, session, seq), tally


def check_tally(env, record, tally, session, seq):
    check_summary(env, record, tally.values, session, seq, exchanges=tally.exchanges,
                  dropped=tally.dropped, flagged=tally.flagged, integrity=tally.integrity())


@cocotb.test()
async def test_floor_below(dut):
    """Exchanges below the floor are flagged and left out, on the whole RTT before the range check."""
    recip = rtt_ref.recip_for(5.18e9)
    env = await setup(dut, recip=recip, floor_en=1, floor=300000)
    raw = [299999, 300000, 250000, 400000, -5, 1 << 23, 310000, -(1 << 40)]
    exchanges = [plain(0, 0, value) for value in raw]
    record, tally = await run_burst(env, 21, 1, exchanges)
    check_tally(env, record, tally, 21, 1)
    assert [e.flag for e in exchanges] == [1, 0, 1, 0, 1, 0, 0, 1]
    assert record["n_flagged"] == 4 and record["n_stored"] == 3 and record["n_dropped"] == 5
    env.log.info("floor 300000 ps: flags %s, %s", [e.flag for e in exchanges], short(record))

    # A floor at the top of its range flags values past the stored range too
    env.set_config(floor=(1 << 31) - 1)
    exchanges = [plain(0, 0, value) for value in (1 << 23, (1 << 31) - 2, (1 << 31) - 1, 1 << 40)]
    record, tally = await run_burst(env, 22, 2, exchanges)
    check_tally(env, record, tally, 22, 2)
    assert [e.flag for e in exchanges] == [1, 1, 0, 0]
    assert record["status"] == rtt_ref.SST_INVALID and record["n_flagged"] == 2

    # The most negative floor flags only RTTs under -2^31, which the range check drops anyway
    env.set_config(floor=-(1 << 31))
    exchanges = [plain(0, 0, value) for value in (-(1 << 31), -(1 << 31) - 1, -(1 << 23), 7)]
    record, tally = await run_burst(env, 23, 3, exchanges)
    check_tally(env, record, tally, 23, 3)
    assert [e.flag for e in exchanges] == [0, 1, 0, 0]
    env.check_answers()


@cocotb.test()
async def test_floor_negative_rtt(dut):
    """An RTT of -400 ps across the wrap is flagged by a floor of 0 and sorts below the rest."""
    recip = rtt_ref.recip_for(5.18e9)
    env = await setup(dut, recip=recip, floor_en=1, floor=0)
    negative = negative_exchange(0, 0, recip)
    value = rtt_ref.rtt(*negative.t, negative.cfo, recip)
    assert value == -400 and model_rtt.rtt_ps(*negative.t, negative.cfo, recip) == -400
    exchanges = [plain(0, 0, 1000), negative, plain(0, 0, 2000), negative_exchange(0, 0, recip, False)]
    record, tally = await run_burst(env, 31, 1, exchanges)
    check_tally(env, record, tally, 31, 1)
    assert [e.flag for e in exchanges] == [0, 1, 0, 1]
    assert record["n_stored"] == 2 and record["rtt_min"] == 1000 and record["integrity"] == 8
    env.log.info("R = -400 ps flagged with floor 0: %s", short(record))

    # A floor below it keeps it, and the minimum and mean are signed
    env.set_config(floor=-401)
    exchanges = [plain(0, 0, 1000), negative_exchange(0, 0, recip), plain(0, 0, -50)]
    record, tally = await run_burst(env, 32, 2, exchanges)
    check_tally(env, record, tally, 32, 2)
    assert [e.flag for e in exchanges] == [0, 0, 0]
    assert record["rtt_min"] == -400 and record["n_flagged"] == 0
    env.log.info("R = -400 ps kept with floor -401: %s", short(record))

    # The verifier's model gives the same statistics for the exchanges kept
    check_against_model(record, exchanges, env.trim_frac, recip, 32, 2)
    env.check_answers()


@cocotb.test()
async def test_floor_disabled(dut):
    """With the enable clear nothing is flagged, however far below the floor."""
    recip = rtt_ref.recip_for(2.412e9)
    env = await setup(dut, recip=recip, floor_en=0, floor=(1 << 31) - 1)
    exchanges = [plain(0, 0, value) for value in (-400, 0, 5000, -(1 << 23), (1 << 23) - 1)]
    exchanges.append(negative_exchange(0, 0, recip))
    record, tally = await run_burst(env, 41, 1, exchanges)
    check_tally(env, record, tally, 41, 1)
    assert all(e.flag == 0 for e in exchanges)
    assert record["n_stored"] == 6 and record["rtt_min"] == -(1 << 23)
    env.log.info("floor disabled: every exchange stored, %s", short(record))
    env.check_answers()


@cocotb.test()
async def test_floor_blank_answers(dut):
    """Transfers with no RTT are answered in the next cycle with the flag clear."""
    env = await setup(dut, floor_en=1, floor=(1 << 31) - 1)

    # No valid stamps
    exchanges = [plain(0, 0, 5, stamps_valid=0), plain(0, 0, 5), plain(0, 0, 5, stamps_valid=0)]
    record, tally = await run_burst(env, 51, 1, exchanges)
    check_tally(env, record, tally, 51, 1)
    for exchange, flag in zip(exchanges, [0, 1, 0]):
        assert exchange.flag == flag
        if not exchange.stamps_valid:
            assert exchange.answer_cycle == exchange.taken_cycle + 1
    env.log.info("stamps_valid = 0 answered one cycle after the transfer, flag clear")

    # No known burst
    orphan = env.send(plain(52, 3, 5))
    await env.wait_answers()
    assert orphan.flag == 0 and orphan.answer_cycle == orphan.taken_cycle + 1
    assert int(dut.cnt_orphans.value) == 1

    # A draining burst still gets its flag, but stores nothing
    slot = await start_burst(env, 53, seq=4)
    env.send(plain(53, slot, (1 << 31) - 1, integrity=1))
    await env.wait_answers()
    await env.abort(53)
    late = [plain(53, slot, 100, integrity=4), plain(53, slot, (1 << 31) - 1),
            plain(53, slot, 100, stamps_valid=0)]
    for exchange in late:
        env.send(exchange)
    await env.wait_answers()
    assert [e.flag for e in late] == [1, 0, 0]
    await env.credit()
    await env.wait_summaries(2)
    record = find(env, 53, 4)
    assert record["status"] == rtt_ref.SST_ABORTED, short(record)
    assert (record["n_exchanges"], record["n_stored"], record["n_dropped"]) == (4, 0, 4)
    assert record["n_flagged"] == 1 and record["integrity"] == 0b1101, short(record)
    env.log.info("draining burst flagged and counted: %s", short(record))
    env.check_answers()


@cocotb.test()
async def test_floor_summary_causes(dut):
    """The summary ORs the causes of every exchange and counts those left out by the floor."""
    rng = random.Random(cocotb.RANDOM_SEED + 97)
    carrier = 5.5e9
    recip = rtt_ref.recip_for(carrier)
    env = await setup(dut, trim_frac=32, recip=recip, floor_en=1, floor=0)
    for seq in range(1, 7):
        exchanges = []
        for _ in range(rng.randrange(1, 33)):
            exchange = random_exchange(rng, 0, 0, recip, carrier)
            exchange.integrity = rng.choice([0, 0, 0, 1, 2, 4])
            exchange.stamps_valid = int(rng.random() > 0.1)
            exchanges.append(exchange)
        if seq == 6:
            exchanges = [e for e in exchanges if rtt_ref.rtt(*e.t, e.cfo, recip) < 0] or exchanges
        record, tally = await run_burst(env, 60 + seq, seq, exchanges)
        check_tally(env, record, tally, 60 + seq, seq)
        env.log.info("burst %d: %d exchanges, integrity %x, %d flagged", seq, len(exchanges),
                     record["integrity"], record["n_flagged"])

    # More than 63 flagged exchanges saturate the count
    env.set_config(floor=(1 << 31) - 1)
    exchanges = [plain(0, 0, k) for k in range(70)]
    record, tally = await run_burst(env, 70, 9, exchanges)
    check_tally(env, record, tally, 70, 9)
    assert record["n_flagged"] == 63 and record["n_exchanges"] == 63
    env.check_answers()


@cocotb.test()
async def test_floor_answers_in_order(dut):
    """Back-to-back transfers of several bursts are answered in order, also while a close runs."""
    rng = random.Random(cocotb.RANDOM_SEED + 101)
    carrier = 6.115e9
    recip = rtt_ref.recip_for(carrier)
    env = await setup(dut, recip=recip, floor_en=1, floor=-(1 << 20))
    slots = {}
    tallies = {}
    for session in (80, 81, 82):
        slots[session] = await start_burst(env, session, seq=1)
        tallies[session] = rtt_ref.BurstTally(recip, 1, -(1 << 20))

    # Fill one burst so that its close keeps the multiplier busy
    for k in range(32):
        exchange = plain(82, slots[82], 1000 * k + rng.randrange(1000))
        exchange.expected_flag = tallies[82].add(exchange.t, exchange.cfo)
        env.send(exchange)
    await env.wait_answers(limit=20000)
    await env.burst_end(82, credit_delay=None)

    sent = []
    for k in range(40):
        session = rng.choice([80, 81, 99])
        slot = slots.get(session, 5)
        choice = rng.random()
        if choice < 0.2:
            exchange = plain(session, slot, 0, stamps_valid=0)
        elif choice < 0.45:
            exchange = plain(session, slot, -(1 << 20) - rng.randrange(1, 1 << 20))
        else:
            exchange = random_exchange(rng, session, slot, recip, carrier)
        if session in tallies:
            exchange.expected_flag = tallies[session].add(exchange.t, exchange.cfo,
                                                          exchange.stamps_valid)
        else:
            exchange.expected_flag = False
        sent.append(env.send(exchange))
    await env.wait_answers(limit=20000)
    await env.credit()
    env.check_answers()
    latency = [e.answer_cycle - e.taken_cycle for e in sent]
    computed = [lat for e, lat in zip(sent, latency) if e.stamps_valid and e.session != 99]
    env.log.info("%d transfers answered in order, with an RTT after %d to %d cycles (bound %d), "
                 "without one after 1", len(sent), min(computed), max(computed), ANSWER_MAX)
    assert max(latency) <= ANSWER_MAX
    for exchange, lat in zip(sent, latency):
        assert bool(exchange.flag) == exchange.expected_flag
        if not exchange.stamps_valid or exchange.session == 99:
            assert lat == 1
    for session in (80, 81):
        await env.burst_end(session)
    await env.wait_summaries(3)
    for session in (80, 81, 82):
        check_tally(env, find(env, session), tallies[session], session, 1)
