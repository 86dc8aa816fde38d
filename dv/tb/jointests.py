"""Follow-up limit and claim timing at the top"""

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from swrmodel import channels
from swrmodel import exchange as ex
from swrmodel import measure as meas
from swrmodel.sched import FU_DIFF_LIMIT
from swrmodel.timebase import SAMPLE_PERIOD_PS, TS_MOD, ts_diff

from . import regs
from .exchtests import exchange_config, meas_config, request_of, run_responders, two_path_channel
from .hosttests import read_time_exact
from .peer import wait_measurements
from .signals import read

# Step of the time base in the limit test, so 2^32 ps pass in 65,538 cycles
LIMIT_INCREMENT = 0xFFFF

# The event phase stays below one clock period
PHASE_LIMIT = 2352
COARSE_LIMIT = 400
COARSE_MIN = -(1 << 15)

# Turnaround t4 - t1 of each exchange modulo 2^48, None for an ordinary short one.
# The last placed one has t4 a picosecond before t1.
LIMIT_CASES = (FU_DIFF_LIMIT - 1, FU_DIFF_LIMIT, FU_DIFF_LIMIT + (1 << 20),
               FU_DIFF_LIMIT - (1 << 20), TS_MOD - 1, None)


def turnaround(t1, t4):
    return (t4 - t1) % TS_MOD


async def follow_up_limit(env):
    """Turnarounds just under, at and over 2^32 ps, with follow-up stamps only under it"""
    session = 19
    bw = 0
    configs = []

    # run the time base fast so a turnaround of 2^32 ps takes 65,538 cycles
    await env.host.set_increment(LIMIT_INCREMENT, 0, env.timeline)
    await env.clock.cycles(4)
    await read_time_exact(env)

    def place_rx(request, tx, channel, toff):
        wanted = LIMIT_CASES[request.token - 1]
        if wanted is None:
            return None
        target = (tx.stamp + wanted) % TS_MOD
        config = configs[0]
        beats = [channel.beats(c) for c in range(channel.chains)]
        result = meas.measure(meas_config(config), beats, toff, bw)
        assert result.valid, f"token {request.token}: the model finds no first path"
        # ToA of a zero base time and coarse index; both add to it linearly
        base = meas.arrival(result, 0, 0, bw, config.rx_cal)
        period = SAMPLE_PERIOD_PS[bw]

        def place(event, cycle):
            time, _ = env.stamp(cycle)
            coarse, phase = divmod(ts_diff(target, time + base), period)
            if coarse > COARSE_LIMIT or phase >= PHASE_LIMIT:
                return False
            assert coarse >= COARSE_MIN, f"token {request.token}: no cycle fits the target"
            event.coarse, event.phase = coarse, phase
            env.log(f"token {request.token}: response placed in cycle {cycle}, coarse {coarse}, "
                    f"phase {phase} ps")
            return True

        return place

    # give every response one clear path to place
    def channel_for(request):
        return channels.single_path(4.0, n_fft=64, bw_mhz=20, chains=2, snr_db=30,
                                    seed=1900 + request.token)

    # report every case before the first error of the run fails the test
    try:
        await run_responders(
            env, [session], exchanges=len(LIMIT_CASES), channel_for=channel_for,
            adjust=configs.append, limit=1500000, collect_every=5000, toff=(0, 1),
            peer_options=dict(place_rx=place_rx, txd_first=True))
        run_error = None
    except AssertionError as error:
        run_error = error
    records = [ex.decode(word) for word in env.host.records]

    # check each placed turnaround and the request after it
    stamps = {r.token: (r.t1, r.t4) for r in records if isinstance(r, ex.Record)}
    failures = []
    for token, wanted in enumerate(LIMIT_CASES, start=1):
        if wanted is None:
            continue
        if token not in stamps:
            failures.append(f"no record of token {token}")
            continue
        t1, t4 = stamps[token]
        seen = turnaround(t1, t4)
        env.log(f"token {token}: turnaround {wanted:#x} ps placed, {seen:#x} in the record")
        if seen != wanted:
            failures.append(f"token {token}: turnaround {seen:#x} in the record")

        # expect stamps in the next request only under the limit
        request = request_of(env, session, token + 1)
        fields = (request.fu_valid, request.fu_token, request.fu_t1, request.fu_t4)
        expected = (1, token, t1, t4) if wanted < FU_DIFF_LIMIT else (0, 0, 0, 0)
        env.log(f"request {token + 1}: follow-up {fields}, model {expected}")
        if fields != expected:
            failures.append(f"request {token + 1} after a turnaround of {wanted:#x} ps: "
                            f"follow-up (valid, token, t1, t4) {fields}, expected {expected}")
    assert not failures, f"{len(failures)} follow-ups wrong, first: {failures[0]}"
    if run_error is not None:
        raise run_error


# MAC RX events from this many cycles before to this many after the result is counted
SWEEP_BEFORE = 24
SWEEP_AFTER = 8
SWEEP_SPARE = 2
SWEEP_TICK = 500
SWEEP_TIMEOUT = 100000


async def watch_rises(env, rises):
    """Append the cycle of every rising edge of irq"""
    previous = 0
    while True:
        await RisingEdge(env.dut.clk)
        await ReadOnly()
        value = read(env.dut.irq)
        if value and not previous:
            rises.append(env.clock.now())
        previous = value


class CompletionProbe:
    """Brackets the cycle in which MEAS_DONE steps, by reading it back to back"""

    def __init__(self, env):
        self.env = env

    async def bracket(self, before, limit=60000):
        env = self.env
        last_old = env.clock.now()
        for _ in range(limit // 4):
            issued = env.clock.now()
            value = await env.host.counter("MEAS_DONE")
            if value > before:
                return last_old, env.clock.now()
            last_old = issued
        raise AssertionError("MEAS_DONE did not step")


def measurable_channel(env, log2n=6, toff=0):
    """The first two-path channel from the test's seed on that the model measures as valid"""
    model = meas_config(exchange_config(log2n))
    for offset in range(64):
        channel = two_path_channel(np.random.default_rng(env.seed + offset), log2n, 0, 2)
        beats = [channel.beats(chain) for chain in range(channel.chains)]
        if meas.measure(model, beats, toff, 0).valid:
            if offset:
                env.log(f"channel of seed {env.seed + offset}, the first measured as valid")
            return channel
    raise AssertionError("no two-path channel is measured as valid")


async def claim_result_sweep(env):
    """The MAC's RX event moved one cycle at a time across the result write"""
    session = 20
    window = list(range(-SWEEP_BEFORE, SWEEP_AFTER + 1))
    exchanges = 1 + len(window) + SWEEP_SPARE
    assert exchanges % 2 == 0
    probe = CompletionProbe(env)
    channel = measurable_channel(env)
    state = dict(latency=None, bracket=None)
    covered = {}
    brackets = {}
    pending = {}
    deliveries = {}
    rises = []

    # raise irq on every delivered record, so its cycle is seen at the port
    await env.host.write32(regs.COAL_COUNT, 1)
    await env.host.write32(regs.COAL_TIME, 0)
    await env.host.write32(regs.IRQ_ENABLE, regs.IRQ_RECORDS)
    watcher = cocotb.start_soon(watch_rises(env, rises))

    async def first_beat(event):
        while event.tag not in env.phy.first_beats:
            await RisingEdge(env.dut.clk)
        return env.phy.first_beats.pop(event.tag)

    async def before_rx(request, event):
        start = await first_beat(event)
        await env.host.write32(regs.IRQ_STATUS, regs.IRQ_RECORDS)
        before = await env.host.counter("MEAS_DONE")
        if state["latency"] is None:
            # find the completion in the first exchange, then send the event late
            low, high = await probe.bracket(before)
            state["latency"] = high - start
            state["bracket"] = (low - start, high - start)
            env.log(f"MEAS_DONE steps {low - start} to {high - start} cycles after the "
                    f"first beat")
            return
        missing = [offset for offset in window if offset not in covered]
        offset = missing[0] if missing else env.rng.choice(window)
        target = start + state["latency"] + offset
        pending[request.token] = (start, cocotb.start_soon(probe.bracket(before)))
        wait = target - 1 - env.clock.now()
        assert wait > 0, f"token {request.token}: offset {offset} already passed"
        await ClockCycles(env.dut.clk, wait)
        await ReadOnly()

    async def delivered(start, limit=20000):
        for _ in range(limit // 50):
            later = [cycle for cycle in rises if cycle > start]
            if later:
                return later[0] - start
            await ClockCycles(env.dut.clk, 50)
        raise AssertionError("no record delivered")

    async def settle(request, finished):
        if request.token in pending:
            start, task = pending.pop(request.token)
            low, high = await task
            sent_cycle, item = env.mac.rx.sent[-1]
            assert item.token == request.token
            offset = sent_cycle - 1 - (start + state["latency"])
            covered.setdefault(offset, []).append(request.token)
            brackets[request.token] = (low - start, high - start)
            await wait_measurements(env, finished + 1)
            delivery = await delivered(start)
            deliveries.setdefault(offset, []).append(delivery)
            env.log(f"token {request.token}: RX event {offset:+d} cycles from the completion, "
                    f"MEAS_DONE stepped {low - start} to {high - start} and the record was "
                    f"delivered {delivery} cycles after the first beat")
            return
        await wait_measurements(env, finished + 1)

    def adjust(config):
        config.tick = SWEEP_TICK

    # two bursts back to back, because a burst holds at most 32 exchanges
    peer, records = await run_responders(
        env, [session], exchanges=exchanges // 2, channel_for=lambda request: channel,
        adjust=adjust, xchg_timeout=SWEEP_TIMEOUT, limit=1800000, collect_every=4000,
        coarse=(0, 1), toff=(0, 1), context=dict(num_bursts=2, burst_period=1),
        peer_options=dict(before_rx=before_rx, settle=settle, txd_first=True))

    statuses = [r.status_name for r in records if isinstance(r, ex.Record)]
    assert statuses == ["XST_COMPLETE"] * exchanges, f"record statuses {statuses}"
    missing = [offset for offset in window if offset not in covered]
    assert not missing, f"offsets never reached: {missing}"

    # check that the completion stayed put, or the offsets mean nothing
    bounds = [state["bracket"]] + list(brackets.values())
    low = max(bound[0] for bound in bounds)
    high = min(bound[1] for bound in bounds)
    env.log(f"MEAS_DONE steps {low} to {high} cycles after the first beat in every exchange, "
            f"offsets reached by tokens {dict(sorted(covered.items()))}")
    assert low <= high, f"the completion moved between exchanges: {bounds}"
    lost = await env.host.counter("FTAB_CLAIM_LOST")
    assert lost == 0, f"{lost} frame-table claims lost"

    # check that the claim crossed the result write inside the window
    watcher.cancel()
    earliest = max(deliveries[window[0]])
    latest = min(deliveries[window[-1]])
    waiting = [offset for offset in window if max(deliveries[offset]) == earliest]
    env.log(f"record delivered {earliest} cycles after the first beat while the claim waits "
            f"for the result (offsets {waiting[0]} to {waiting[-1]}), {latest} at "
            f"{window[-1]:+d}")
    assert latest > earliest + 1, \
        f"the record time does not rise across the window: {dict(sorted(deliveries.items()))}"
