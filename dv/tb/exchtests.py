"""End-to-end exchange checks shared by both tops"""

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

from swrmodel import channels
from swrmodel import exchange as ex
from swrmodel import measure as meas
from swrmodel import rtt
from swrmodel.pkg import struct
from swrmodel.timebase import FP_FRAC_W

from . import regs, sessions
from .config import BlockConfig, program, standard_map
from .meastests import Tags
from .peer import InitiatorPeer, ResponderPeer


def meas_config(config, map_index=0):
    det = config.detector
    fields = det.as_dict()
    fields.update(config.thresholds.detector().as_dict())
    return meas.MeasConfig(tone_map=config.maps[map_index], det=fields,
                           tail_start=det.tail_start, tail_log2len=det.tail_log2len,
                           rx_cal=config.rx_cal, refine_enable=config.refine,
                           fit_tol=config.fit_tol, path_thresh=config.path_thresh,
                           pulse=config.pulses[map_index])


def predictor(config, bw, map_index=0, observe=None):
    """Frame-table answer of a measurement, from the model"""
    model = meas_config(config, map_index)

    def predict(channel, rx_event, t_base, epoch):
        beats = [channel.beats(c) for c in range(channel.chains)]
        result = meas.measure(model, beats, rx_event.toff, bw, rx_event.tag)
        if observe is not None:
            observe(channel, rx_event, result)
        if not result.valid:
            return ex.Stamp("MEAS_INVALID", 0, epoch, channel.cfo_hz, result.snr,
                            result.los_ratio, result.chain)
        arrival = meas.arrival(result, t_base, rx_event.coarse, bw, config.rx_cal)
        return ex.Stamp("MEAS_DONE", arrival, epoch, channel.cfo_hz, result.snr,
                        result.los_ratio, result.chain, result.integrity)

    return predict


def exchange_config(log2n, tick=2000, taper=0):
    config = BlockConfig(tick=tick)
    config.detector.window = min(64, (1 << log2n) // 2)
    config.detector.tail_start = (1 << log2n) // 2
    config.detector.tail_log2len = min(8, log2n - 2)
    config.detector.precursor = min(64, (1 << log2n) // 4)
    config.add_map(0, standard_map(log2n, taper=taper))
    config.tx_cal = [(37 * i - 200) for i in range(16)]
    config.rx_cal = [(-53 * i + 311) for i in range(16)]
    return config


async def run_responders(env, session_ids, exchanges, log2n=6, bw=0, chains=2,
                         channel_for=None, ack=None, limit=400000, ring_log2=6, hook=None,
                         collect_every=500, context=None, coarse=None, drain=False, taper=0,
                         first_tag=1, toff=None, observe=None, after_tx=None, lose=None,
                         xchg_timeout=None, service=None, adjust=None, predict_for=None,
                         peer_options=None):
    """Responder sessions running until every exchange has a record"""
    config = exchange_config(log2n, tick=2000 << max(0, log2n - 6), taper=taper)
    if xchg_timeout is not None:
        config.xchg_timeout = xchg_timeout
    if adjust is not None:
        adjust(config)
    env.host.ring_log2 = ring_log2
    await env.host.wait_sweep()
    await program(env.host, config)
    if channel_for is None:
        def channel_for(request):
            return two_path_channel(rng_numpy(env, request), log2n, bw, chains)
    predict = predictor(config, bw, observe=observe) if predict_for is None else predict_for(config)
    peer = ResponderPeer(env, config, predict, channel_for, bw,
                         seed=env.seed, ack=ack or (lambda request: 0), hook=hook,
                         tags=Tags(first_tag), after_tx=after_tx, lose=lose,
                         **(peer_options or {}))
    if coarse is not None:
        peer.coarse = coarse
    if toff is not None:
        peer.toff = toff
    peer.start()
    await env.host.start_ring()
    for session in session_ids:
        peer.add_session(session, sessions.Session(exchanges=exchanges, **(context or {})))
        await sessions.responder(env.host, session, exchanges=exchanges, **(context or {}))
    refine = regs.CTRL_REFINE if config.refine else 0
    await env.host.write32(regs.CTRL, regs.CTRL_INGEST | refine | regs.CTRL_XCHG)
    wanted = len(session_ids) * exchanges * (context or {}).get("num_bursts", 1)
    records = []
    env.peer = peer
    for _ in range(limit // collect_every):
        await env.clock.cycles(collect_every)
        if service is not None:
            await service()
        for word in await env.host.collect():
            records.append(peer.scoreboard.observe(word))
        if peer.scoreboard.matched >= wanted and not peer.scoreboard.expected:
            break
    statuses = {}
    for record in records:
        if isinstance(record, ex.Record):
            statuses[record.status_name] = statuses.get(record.status_name, 0) + 1
    env.log(f"{peer.requests} requests, {peer.scoreboard.matched} records matched, {statuses}")
    for task in peer.tasks:
        if drain:
            await task
        elif not task.done():
            task.cancel()
    assert not peer.errors, f"{len(peer.errors)} follow-up errors, first: {peer.errors[0]}"
    peer.scoreboard.check()
    return peer, records


def two_path_channel(rng, log2n, bw, chains):
    """A direct path and one weaker echo six to twelve samples later"""
    direct = rng.uniform(2.0, 6.0)
    echo = direct + rng.uniform(6.0, 12.0)
    gain = 10 ** (rng.uniform(-12.0, -6.0) / 20)
    paths = []
    for _ in range(chains):
        phases = rng.uniform(0.0, 2 * np.pi, 2)
        paths.append([channels.Path(direct, complex(np.exp(1j * phases[0]))),
                      channels.Path(echo, complex(gain * np.exp(1j * phases[1])))])
    return channels.make_channel(paths, n_fft=1 << log2n, bw_mhz=20 << bw,
                                 bins=channels.default_tones(1 << log2n), snr_db=30.0, rng=rng,
                                 cfo_ppm=rng.uniform(-20.0, 20.0))


def rng_numpy(env, request):
    return np.random.default_rng((env.seed << 16) ^ (request.session << 8) ^ request.token)


async def responder_exchange(env):
    """One responder session, ToA and ToD bit for bit with the model"""
    await run_responders(env, [0], exchanges=3)


async def accuracy_channel_exchange(env, exchanges=2):
    """Channels of the accuracy set at 80 MHz and 1024 points, every chain of the build"""
    chains = 4 if env.full else 2

    def channel_for(request):
        return channels.accuracy_channel(1000 + request.token, chains=chains)

    await run_responders(env, [5], exchanges=exchanges, log2n=10, bw=2, chains=chains,
                         channel_for=channel_for, taper=160, limit=1000000, collect_every=2000)


async def reset_during_exchanges(env):
    """Reset while a session runs: no record from before, a clean start after"""
    config = exchange_config(6)
    await env.host.wait_sweep()
    await program(env.host, config)

    def channel_for(request):
        return two_path_channel(rng_numpy(env, request), 6, 0, 2)

    peer = ResponderPeer(env, config, predictor(config, 0), channel_for, 0, seed=env.seed)
    peer.start()
    await env.host.start_ring()
    peer.add_session(3, sessions.Session(exchanges=4))
    await sessions.responder(env.host, 3, exchanges=4)
    await env.host.write32(regs.CTRL, regs.CTRL_INGEST | regs.CTRL_REFINE | regs.CTRL_XCHG)

    # let the second exchange get under way, then reset at a seeded point
    for _ in range(400):
        await env.clock.cycles(250)
        if peer.requests >= 2:
            break
    assert peer.requests >= 2, "the session did not reach its second exchange"
    await env.clock.cycles(env.rng.randrange(50, 3000))
    peer.stop()
    env.log(f"reset after {peer.requests} requests")
    await env.reset()
    await env.host.wait_sweep()
    await env.clock.cycles(3000)
    stale = await env.host.collect()
    assert not stale, f"{len(stale)} records after a reset in mid-exchange"
    state = await sessions.state(env.host, 3)
    assert state["state"] == "free" and state["token"] == 0, f"session after reset: {state}"

    # everything starts afresh: the tokens count from 1 again
    env.mac.requests.queue = type(env.mac.requests.queue)()
    await run_responders(env, [3], exchanges=2, first_tag=100)


async def many_sessions(env, count=4, exchanges=2):
    """Several sessions at once: nothing lost, duplicated or misplaced"""
    await run_responders(env, list(range(1, 1 + count)), exchanges=exchanges)


async def undetectable_path(env):
    """A response with only noise gives an invalid record and no time"""
    def channel_for(request):
        return channels.noise_only(n_fft=64, bw_mhz=20, chains=2, seed=request.token)

    peer, records = await run_responders(env, [3], exchanges=2, channel_for=channel_for)
    for record in records:
        if isinstance(record, ex.Record):
            assert record.toa_valid == 0 and record.t4 == 0
            assert record.status == ex.XST["XST_INVALID"]


# fp_result_t bits of flags.wrapped and credible, as the package places them
FP_RESULT = struct("fp_result_t")
FP_WRAPPED_BIT = FP_RESULT.fields["flags"].lsb + struct("fp_flags_t").fields["wrapped"].lsb
FP_CREDIBLE_BIT = FP_RESULT.fields["credible"].lsb


def watch_detector(env):
    """Collect (credible, wrapped) of every result the detector hands over"""
    handed = []

    async def watch():
        detector = env.dut.dut.u_core.u_fp_detect
        while True:
            await RisingEdge(detector.out_valid)
            await ReadOnly()
            value = int(detector.result.value)
            handed.append(((value >> FP_CREDIBLE_BIT) & 1, (value >> FP_WRAPPED_BIT) & 1))

    return cocotb.start_soon(watch()), handed


async def wrapped_first_path(env):
    """A first path before the event wraps to the end of the CIR"""
    def channel_for(request):
        return channels.single_path(-1.5, n_fft=64, bw_mhz=20, chains=2, snr_db=30,
                                    seed=request.token)

    watcher, handed = watch_detector(env)
    await run_responders(env, [4], exchanges=2, channel_for=channel_for)
    watcher.cancel()
    env.log(f"detector results (credible, wrapped): {handed}")


# Direct path and optional stronger echo, in samples at 80 MHz and 1024 points
WRAPPED_CASES = ((-1.5, None), (-0.3, None), (-1.5, 2.5), (-0.3, 3.0))
WRAPPED_DIRECT_GAIN = 0.7
WRAPPED_TOLERANCE_NS = 0.5


def wrapped_channel(case, chains, seed):
    """A direct path before the event, alone or under a stronger echo after index 0"""
    direct, echo = case
    rng = np.random.default_rng(seed)
    paths = []
    for _ in range(chains):
        phases = rng.uniform(0.0, 2 * np.pi, 2)
        gain = WRAPPED_DIRECT_GAIN if echo is not None else 1.0
        chain = [channels.Path(direct, complex(gain * np.exp(1j * phases[0])))]
        if echo is not None:
            chain.append(channels.Path(echo, complex(np.exp(1j * phases[1]))))
        paths.append(chain)
    return channels.make_channel(paths, n_fft=1024, bw_mhz=80, bins=channels.default_tones(1024),
                                 snr_db=30.0, rng=rng)


async def wrapped_first_path_accuracy(env):
    """Negative delays wrapped to the end of the CIR give valid, accurate arrival times"""
    chains = 4 if env.full else 2
    seen = []

    def channel_for(request):
        case = WRAPPED_CASES[(request.token - 1) % len(WRAPPED_CASES)]
        return wrapped_channel(case, chains, 3000 + request.token)

    def observe(channel, rx_event, result):
        seen.append((channel, rx_event, result))

    watcher, handed = watch_detector(env)
    # a small timing offset keeps the direct path before index 0
    await run_responders(env, [6], exchanges=len(WRAPPED_CASES), log2n=10, bw=2, chains=chains,
                         channel_for=channel_for, taper=160, limit=1000000, collect_every=2000,
                         toff=(-20, 20), observe=observe)
    watcher.cancel()
    env.log(f"detector results (credible, wrapped): {handed}")
    assert len(seen) == len(WRAPPED_CASES), f"{len(seen)} measurements predicted"
    assert any(credible and wrapped for credible, wrapped in handed), \
        "the detector handed over no credible wrapped first path"
    ts_ns = channels.sample_period_ps(80) / 1000.0
    wrapped = 0
    for channel, rx_event, result in seen:
        truth = channel.first_path_delay - rx_event.toff / 1024
        echo = len(channel.paths[0]) > 1
        assert result.valid, f"direct path {channel.first_path_delay} (echo {echo}): invalid result"
        error_ns = (result.fp_pos / (1 << FP_FRAC_W) - truth) * ts_ns
        wrapped += int(result.flags["wrapped"])
        env.log(f"direct path {channel.first_path_delay}, echo {echo}, offset {rx_event.toff}: "
                f"position {result.fp_pos}, error {error_ns:+.3f} ns, "
                f"detector {'wrapped' if result.flags['wrapped'] else 'not wrapped'}")
        assert abs(error_ns) <= WRAPPED_TOLERANCE_NS, f"error {error_ns:.3f} ns"
    assert wrapped, "the model's detector found no credible wrapped first path"


async def saturated_estimate(env):
    """A saturated chain is never credible, the other chain decides"""
    def channel_for(request):
        channel = channels.single_path(4.0, n_fft=64, bw_mhz=20, chains=2, snr_db=30,
                                       seed=request.token)
        channel.sat[0, 5] = True
        return channel

    await run_responders(env, [5], exchanges=2, channel_for=channel_for)


async def timestamp_wrap(env):
    """Load the counter just below 2^48 so the exchange's stamps straddle the wrap"""
    loaded = []

    async def hook(request):
        if not loaded:
            # the time base wraps about 15 cycles after the load lands
            await env.host.load_time((1 << 48) - 15 * 2353, env.timeline)
            await env.clock.cycles(4)
            loaded.append(request.token)

    # a late coarse index keeps the arrival after the wrap
    peer, records = await run_responders(env, [2], exchanges=2, hook=hook, coarse=(0, 8))
    wrapped = [r for r in records if isinstance(r, ex.Record) and r.token == loaded[0]]
    assert wrapped, "no record of the exchange across the wrap"
    near_top = (1 << 48) - 10_000_000
    assert wrapped[0].t1 > near_top and wrapped[0].t4 < 10_000_000, \
        f"t1 {wrapped[0].t1:#x} and t4 {wrapped[0].t4:#x} do not straddle the wrap"


async def missing_acknowledgments(env):
    """Frames without acknowledgment are re-sent, then the exchange fails"""
    def ack(request):
        # token 1 of each session fails three times in a row, token 4 once
        return 1 if request.token in (1, 2, 3, 5) else 0

    await run_responders(env, [8, 9], exchanges=3, ack=ack)


async def full_ring(env):
    """Back-to-back bursts into a ring of three records read only now and then"""
    context = dict(num_bursts=2, burst_period=1)
    peer, records = await run_responders(env, [12, 13], exchanges=3, ring_log2=2,
                                         collect_every=20000, context=context, limit=900000)
    space = await env.host.read32(regs.SPACE)
    env.log(f"{len(records)} records through a ring of three, space now {space}")


async def delete_in_flight(env):
    """The host deletes a session whose frame is in flight, then re-creates it"""
    session = 15
    deleted = []

    async def hook(request):
        if request.session == session and request.token == 2 and not deleted:
            resp = await sessions.action(env.host, session, sessions.ACTION_DELETE)
            assert resp == 0, f"delete answered {resp}"
            deleted.append(request.token)
            return True
        return False

    before = sum([await env.host.counter(name) for name in ("MATCH_DUP", "MATCH_STALE", "MATCH_OOO")])
    peer, records = await run_responders(env, [session], exchanges=2, hook=hook, limit=200000,
                                         drain=True)
    await env.clock.cycles(100)
    assert deleted, "no request of the session to delete"
    state = await sessions.state(env.host, session)
    assert state["state"] == "free", f"session state {state}"
    after = sum([await env.host.counter(name) for name in ("MATCH_DUP", "MATCH_STALE", "MATCH_OOO")])
    assert after >= before + 2, "late events of the deleted exchange were not discarded"

    # re-create it: tokens continue, nothing of the old generation comes back
    peer.add_session(session, sessions.Session(exchanges=2))
    await sessions.responder(env.host, session, exchanges=2)
    for _ in range(400):
        await env.clock.cycles(500)
        for word in await env.host.collect():
            peer.scoreboard.observe(word)
        if peer.scoreboard.matched >= len(records) + 2 and not peer.scoreboard.expected:
            break
    peer.scoreboard.check()
    assert not peer.errors


async def backpressure(env):
    """Random ready and valid on every MAC and host port during exchanges"""
    await run_responders(env, [6, 7], exchanges=2)


async def run_initiator(env, session, exchanges, log2n=6, bw=0, chains=2, report_last=True,
                        limit=600000, report_timeout=None, trim_frac=None, abort_at=None,
                        on_abort=None, rtt_for=None, integrity=None, first_tag=1,
                        channel=None, withhold=()):
    """One initiator burst (AP-full): exchange records, then the burst summary"""
    config = exchange_config(log2n)
    config.carrier_recip = rtt.carrier_recip(5.18e9)
    config.integrity = integrity
    if report_timeout is not None:
        config.report_timeout = report_timeout
    if trim_frac is not None:
        config.trim_frac = trim_frac
    await env.host.wait_sweep()
    await program(env.host, config)

    def channel_for(request):
        if channel is not None:
            return channel(request)
        return two_path_channel(rng_numpy(env, request), log2n, bw, chains)

    peer = InitiatorPeer(env, config, predictor(config, bw), channel_for, bw, exchanges,
                         seed=env.seed, report_last=report_last, abort_at=abort_at,
                         on_abort=on_abort, rtt_for=rtt_for, tags=Tags(first_tag),
                         withhold=withhold)
    peer.start()
    await env.host.start_ring()
    await sessions.configure(env.host, session, sessions.Session(exchanges=exchanges, role=1))
    assert await sessions.action(env.host, session, sessions.ACTION_START) == 0
    await env.host.write32(regs.CTRL, regs.CTRL_INGEST | regs.CTRL_REFINE | regs.CTRL_XCHG)
    summaries = []
    waited_for_summary = 0
    records = exchanges if abort_at is None else abort_at
    for _ in range(limit // 1000):
        await env.clock.cycles(1000)
        for word in await env.host.collect():
            record = peer.scoreboard.observe(word)
            if isinstance(record, dict):
                summaries.append((peer.scoreboard.matched, record))
        if peer.scoreboard.matched >= records and not peer.scoreboard.expected:
            # the summary follows the last record within a few thousand cycles
            waited_for_summary += 1000
            if summaries or waited_for_summary >= 50000:
                break
    env.log(f"initiator burst: {peer.scoreboard.matched} exchange records, "
            f"{len(summaries)} summaries")
    peer.scoreboard.check()
    assert len(summaries) == 1, f"{len(summaries)} burst summaries"
    assert summaries[0][0] == records, "the summary came before an exchange record"
    return peer, summaries[0][1], config


async def initiator_burst(env):
    """Every report one exchange late, the last one in a report-only event"""
    peer, summary, config = await run_initiator(env, 10, exchanges=4)
    check_summary(env, peer, summary, config, 10)


async def initiator_missing_report(env):
    """The last report never comes, so that exchange ends with no report"""
    # one clean path, so that every measurement is valid and only the report decides
    def channel(request):
        return channels.single_path(3.0, n_fft=64, bw_mhz=20, chains=2, snr_db=30,
                                    seed=request.token)

    peer, summary, config = await run_initiator(env, 11, exchanges=3, report_last=False,
                                                report_timeout=40000, channel=channel)
    check_summary(env, peer, summary, config, 11)
    assert summary["n_stored"] == 2 and summary["n_dropped"] == 1, \
        f"{summary['n_stored']} stored and {summary['n_dropped']} dropped, expected 2 and 1"



def check_summary(env, peer, summary, config, session, aborted=False):
    """Burst summary against the model's RTT and averaging"""
    thresholds = config.thresholds
    burst = rtt.Burst(session, 1, trim_frac=config.trim_frac, recip=config.carrier_recip,
                      floor_en=thresholds.rtt_floor_en, floor=thresholds.rtt_floor)
    for t1, t2, t3, t4, cfo, valid, causes in peer.ended:
        burst.exchange(t1, t2, t3, t4, cfo, valid, causes)
    expected = burst.summary(aborted=aborted)
    env.log(f"summary {summary}, model {expected}")
    wrong = {name: (summary[name], value) for name, value in expected.items()
             if summary[name] != value}
    assert not wrong, f"summary fields (seen, expected): {wrong}"
    assert summary["word"] >> 186 == 0, "reserved summary bits are not zero"


async def check_settled(env):
    """Every reservation used or given back, and the result space whole again"""
    await env.clock.cycles(200)
    reserved = await env.host.read32(regs.RESERVED)
    space = await env.host.read32(regs.SPACE)
    capacity = (1 << env.host.ring_log2) - 1 if env.full else 32
    env.log(f"settled: {reserved} records reserved, space {space} of {capacity}")
    assert reserved == 0, f"{reserved} records still reserved"
    assert space == capacity, f"space {space}, expected {capacity}"


def request_of(env, session, token):
    found = [r for r in env.mac.requests.received if r.session == session and r.token == token]
    assert found, f"no request of session {session} with token {token}"
    return found[-1]


async def time_step(env):
    """A phase trim between our frame and its acknowledgment ends the exchange XST_TB_STEP"""
    session = 7
    trimmed = []

    async def after_tx(request):
        if request.session == session and request.token == 2 and not trimmed:
            await env.host.trim_phase(-4321, env.timeline)
            trimmed.append(env.host.last_write_cycle)
            env.log(f"phase trimmed in cycle {trimmed[0]}, inside exchange {request.token}")

    peer, records = await run_responders(env, [session], exchanges=3, after_tx=after_tx)
    assert trimmed, "no exchange to trim in"
    steps = [r for r in records if isinstance(r, ex.Record) and r.status_name == "XST_TB_STEP"]
    assert [r.token for r in steps] == [2], f"time-step records for tokens {[r.token for r in steps]}"
    # a time-step exchange gives no follow-up stamps, so no RTT
    assert request_of(env, session, 3).fu_valid == 0, "the request after the trim carried stamps"
    await check_settled(env)


EXCHANGE_TIMEOUT = 50000


async def exchange_timeout(env):
    """The response to one frame never comes, so the exchange ends XST_TIMEOUT"""
    session = 9

    def lose(request):
        return request.session == session and request.token == 2

    peer, records = await run_responders(env, [session], exchanges=3, lose=lose,
                                         xchg_timeout=EXCHANGE_TIMEOUT)
    timeouts = [r for r in records if isinstance(r, ex.Record) and r.status_name == "XST_TIMEOUT"]
    assert [r.token for r in timeouts] == [2], f"timeout records for tokens {[r.token for r in timeouts]}"
    assert request_of(env, session, 3).fu_valid == 0, "the request after the timeout carried stamps"
    await check_settled(env)


async def abort_in_flight(env):
    """Abort keeps the session configured and idle, delete frees it"""
    session = 14
    context = sessions.Session(exchanges=2)
    aborted = []

    async def hook(request):
        if request.session == session and request.token == 2 and not aborted:
            before = await sessions.state(env.host, session)
            resp = await sessions.action(env.host, session, sessions.ACTION_ABORT)
            assert resp == 0, f"abort answered {resp}"
            aborted.append(before)
            env.log(f"aborted session {session} in state {before['state']}, generation {before['gen']}")
            return True
        return False

    names = ("MATCH_DUP", "MATCH_STALE", "MATCH_OOO")
    before = sum([await env.host.counter(name) for name in names])
    peer, records = await run_responders(env, [session], exchanges=2, hook=hook, limit=200000,
                                         drain=True)
    await env.clock.cycles(100)
    assert aborted, "no request of the session to abort"
    state = await sessions.state(env.host, session)
    assert state["state"] == "idle", f"session after abort: {state}"
    assert state["gen"] == (aborted[0]["gen"] + 1) % 16, f"generation after abort: {state}"
    assert not state["linked"], f"session still on the wheel: {state}"
    after = sum([await env.host.counter(name) for name in names])
    assert after >= before + 2, "late events of the aborted exchange were not discarded"

    # the configuration survives an abort, so a start alone runs the session again
    words = [await env.host.read32(sessions.address(session, word)) for word in (0, 1)]
    assert tuple(words) == context.words(), f"configuration after abort {words}"
    peer.add_session(session, context)
    assert await sessions.action(env.host, session, sessions.ACTION_START) == 0, \
        "start after abort refused"
    for _ in range(400):
        await env.clock.cycles(500)
        for word in await env.host.collect():
            peer.scoreboard.observe(word)
        if peer.scoreboard.matched >= len(records) + 2 and not peer.scoreboard.expected:
            break
    peer.scoreboard.check()
    assert not peer.errors, f"{len(peer.errors)} request errors, first: {peer.errors[0]}"

    # a delete frees the session, and a start without configuration is refused
    assert await sessions.action(env.host, session, sessions.ACTION_DELETE) == 0
    state = await sessions.state(env.host, session)
    assert state["state"] == "free", f"session after delete: {state}"
    assert await sessions.action(env.host, session, sessions.ACTION_START) == 2, \
        "start of a deleted session accepted"
    await check_settled(env)


async def initiator_abort(env):
    """Abort of an initiator burst while a peer frame is being measured (AP-full)"""
    session = 16
    aborted = []

    async def on_abort(request, token):
        await env.clock.cycles(20)
        before = await sessions.state(env.host, session)
        resp = await sessions.action(env.host, session, sessions.ACTION_ABORT)
        assert resp == 0, f"abort answered {resp}"
        aborted.append((before, token))
        env.log(f"aborted the burst in state {before['state']} with frame {token} in flight")

    peer, summary, config = await run_initiator(env, session, exchanges=4, abort_at=3,
                                                on_abort=on_abort)
    assert aborted, "the burst was not aborted"
    check_summary(env, peer, summary, config, session, aborted=True)
    state = await sessions.state(env.host, session)
    assert state["state"] == "idle", f"session after abort: {state}"
    assert state["gen"] == (aborted[0][0]["gen"] + 1) % 16, f"generation after abort: {state}"
    await check_settled(env)


async def initiator_invalid_summary(env):
    """Half trimmed from each end leaves fewer than two values: SST_INVALID (AP-full)"""
    session = 17
    peer, summary, config = await run_initiator(env, session, exchanges=3, trim_frac=0x80)
    check_summary(env, peer, summary, config, session)
    assert summary["status"] == 1, f"summary status {summary['status']}, expected SST_INVALID"
    await check_settled(env)


# Direct path 30 dB down on the strongest chain, clear on the weaker ones
FADE_GAINS = ((10 ** (-30 / 20), 1.0), (0.6, 0.3), (0.5, 0.5), (0.45, 0.45))
FADE_CASES = ((4.3, 2.0), (6.7, 1.5))
FADE_TOLERANCE_NS = 0.6


def faded_channel(case, seed):
    direct, spacing = case
    rng = np.random.default_rng(seed)
    paths = []
    for direct_gain, echo_gain in FADE_GAINS:
        phases = rng.uniform(0.0, 2 * np.pi, 2)
        paths.append([channels.Path(direct, complex(direct_gain * np.exp(1j * phases[0]))),
                      channels.Path(direct + spacing, complex(echo_gain * np.exp(1j * phases[1])))])
    return channels.make_channel(paths, n_fft=1024, bw_mhz=80, bins=channels.default_tones(1024),
                                 snr_db=30.0, rng=rng)


async def faded_direct_path(env):
    """Path powers that differ between chains (AP-full, 4 chains)"""
    seen = []

    def channel_for(request):
        case = FADE_CASES[(request.token - 1) % len(FADE_CASES)]
        return faded_channel(case, 4000 + request.token)

    def observe(channel, rx_event, result):
        seen.append((channel, rx_event, result))

    # the records match the model first, then the model's results are judged
    await run_responders(env, [18], exchanges=len(FADE_CASES), log2n=10, bw=2, chains=4,
                         channel_for=channel_for, taper=160, limit=1000000, collect_every=2000,
                         toff=(-20, 20), observe=observe)
    assert len(seen) == len(FADE_CASES), f"{len(seen)} measurements predicted"
    ts_ns = channels.sample_period_ps(80) / 1000.0
    failures = []
    for channel, rx_event, result in seen:
        energies = [chain.energy for chain in result.chains]
        assert energies.index(max(energies)) == 0, f"chain energies {energies}"
        truth = channel.first_path_delay - rx_event.toff / 1024
        if not result.valid:
            failures.append(f"direct path {channel.first_path_delay}: invalid result, "
                            f"flags {result.flags}")
            continue
        error_ns = (result.fp_pos / (1 << FP_FRAC_W) - truth) * ts_ns
        env.log(f"direct path {channel.first_path_delay}: chain {result.chain}, "
                f"error {error_ns:+.3f} ns")
        if abs(error_ns) > FADE_TOLERANCE_NS:
            failures.append(f"direct path {channel.first_path_delay}: error {error_ns:+.3f} ns")
    for text in failures:
        env.log(text)
    assert not failures, f"{len(failures)} of {len(seen)} results not valid and within " \
        f"{FADE_TOLERANCE_NS} ns: {failures[0]}"
