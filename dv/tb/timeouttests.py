"""Timeouts, drops and lanes of initiator bursts under a held ring"""

import itertools
import random
from types import SimpleNamespace

import cocotb
from cocotb.triggers import Event, ReadOnly

from swrmodel import channels
from swrmodel import exchange as ex
from swrmodel import rtt
from swrmodel import timebase as tbm
from swrmodel.sched import SessionModel

from . import regs, sessions
from .config import program
from .exchtests import check_settled, check_summary, exchange_config, predictor
from .mac import RxEvent, TxDone
from .meastests import Tags
from .peer import measurements_finished, wait_measurements
from .signals import read

# XCHG_TIMEOUT takes any 24-bit value, so 0 is the least exchange timeout
LEAST_TIMEOUT = 0
WORKING_TIMEOUT = 50000
TICK = 100


def timeout_shift(timeout):
    """Coarse tick shift G of a timeout: at least 2, and the timeout shifted below 128"""
    shift = 2
    while timeout >> shift >= 128:
        shift += 1
    return shift


def latest_end(timeout):
    """Cycles from a slot's stamp to the latest end the specification allows"""
    return timeout + 3 * (1 << timeout_shift(timeout)) + 340


# An open issues within one sweep check and one abort of its request, and an
# OUT_NEXT with a spacing of one tick reaches the MAC port within a tick and
# the wheel's walk and dispatch.
OPEN_SLACK = 20
DISPATCH_SLACK = 44

# An ended initiator exchange reaches the ring through the averaging unit and
# the host interface before its lane is free again.
DELIVERY_SLACK = 300


class Rig:
    """Sends every request to the handler of its session, and keeps the expected records"""

    def __init__(self, env, config, bw=0):
        self.env = env
        self.config = config
        self.bw = bw
        self.predict = predictor(config, bw)
        self.scoreboard = ex.Scoreboard(env.log)
        self.tags = Tags(1)
        self.rng = random.Random(env.seed)
        self.handlers = {}
        self.requests = {}
        self.tasks = []
        self.errors = []
        self.records = []
        self.summaries = []

    def start(self):
        self.tasks.append(cocotb.start_soon(self._loop()))

    def stop(self):
        for task in self.tasks:
            if not task.done():
                task.cancel()

    async def _loop(self):
        while True:
            request = await self.env.mac.requests.queue.get()
            self.requests.setdefault(request.session, []).append(request)
            handler = self.handlers.get(request.session)
            if handler is None:
                self.error(f"request of session {request.session}, which no test started")
                continue
            self.tasks.append(cocotb.start_soon(handler(request)))

    def error(self, text):
        self.errors.append(text)
        self.env.log(text)

    def check_request(self, model, request):
        expected = model.request()
        seen = (request.token, request.role, request.fu_valid)
        wanted = (expected.token, expected.role, expected.fu_valid)
        if seen != wanted:
            self.error(f"session {request.session}: request (token, role, follow-up) {seen}, "
                       f"expected {wanted}")
        return expected

    async def collect(self):
        for word in await self.env.host.collect():
            record = self.scoreboard.observe(word)
            if isinstance(record, dict):
                self.summaries.append((self.scoreboard.matched, record))
            else:
                self.records.append(record)

    async def drain(self, summaries=0, limit=200000, step=1000):
        """Collect until every expected record and the given number of summaries arrived"""
        for _ in range(limit // step):
            await self.env.clock.cycles(step)
            await self.collect()
            if not self.scoreboard.expected and len(self.summaries) >= summaries:
                return
        self.env.log(f"drain ended with {len(self.scoreboard.missing())} records and "
                     f"{summaries - len(self.summaries)} summaries missing")


async def setup(env, report_timeout=None, xchg_timeout=WORKING_TIMEOUT):
    config = exchange_config(6, tick=TICK)
    config.carrier_recip = rtt.carrier_recip(5.18e9)
    config.xchg_timeout = xchg_timeout
    if report_timeout is not None:
        config.report_timeout = report_timeout
    await env.host.wait_sweep()
    await program(env.host, config)
    rig = Rig(env, config)
    rig.start()
    await env.host.start_ring()
    await env.host.write32(regs.CTRL, regs.CTRL_INGEST | regs.CTRL_REFINE | regs.CTRL_XCHG)
    return rig


def hold_ring(env, held):
    """Hold the ring's write address channel, so no record leaves the host interface"""
    env.host.ram.aw_channel.pause = held


async def start_session(rig, session, context, handler):
    rig.handlers[session] = handler
    await sessions.configure(rig.env.host, session, context)
    resp = await sessions.action(rig.env.host, session, sessions.ACTION_START)
    assert resp == 0, f"start of session {session} answered {resp}"


async def settle_counter(env, name, step=300, limit=40):
    """A counter once two reads a few hundred cycles apart agree"""
    value = await env.host.counter(name)
    for _ in range(limit):
        await env.clock.cycles(step)
        again = await env.host.counter(name)
        if again == value:
            return value
        value = again
    raise AssertionError(f"{name} still moving after {step * limit} cycles")


async def fill_ring(rig, session=3, exchanges=10):
    """Hold the ring and fill the host interface with failed exchanges

    Every request of the filler session gets a TX-done with no
    acknowledgment and no retry left, so it ends XST_FAILED at once. Once
    the host interface has taken all the records it can keep without a
    write, the later ones wait at the matcher's port. Returns the count of
    records accepted, which must stay put while the ring is held.
    """
    env = rig.env
    hold_ring(env, True)
    model = SessionModel(session, exchanges=exchanges, retry_limit=0, num_bursts=1)
    model.start()
    answered = []

    async def fail(request):
        expected = rig.check_request(model, request)
        tag = rig.tags.take()
        await env.phy.tx_event(tag, rig.bw, 0, rig.rng.randrange(2352))
        rig.scoreboard.expect(ex.failed_record(session, request.token,
                                               burst_seq=expected.burst_seq))
        model.outcome_next(None)
        await env.clock.cycles(20)
        await env.mac.txd.send(TxDone(session, request.token, tag, 0, 1))
        answered.append(request.token)

    await start_session(rig, session, sessions.Session(exchanges=exchanges, retry_limit=0),
                        fail)
    for _ in range(200):
        await env.clock.cycles(200)
        if len(answered) == exchanges:
            break
    assert len(answered) == exchanges, f"{len(answered)} of {exchanges} filler requests answered"
    accepted = await settle_counter(env, "HOST_EXCHANGES")
    held = await env.host.read32(regs.RES_STATUS) & 0xFFFF
    env.log(f"ring held: {accepted} of {exchanges} filler records accepted, {held} held")
    assert accepted < exchanges, \
        f"the host interface took all {exchanges} filler records with the ring held"
    return accepted


class BurstCounter:
    """Counts the ring's write bursts as their addresses are taken"""

    def __init__(self, env):
        self.env = env
        self.count = 0
        self.task = cocotb.start_soon(self._loop())

    async def _loop(self):
        dut = self.env.dut
        while True:
            await self.env.clock.edge()
            await ReadOnly()
            if read(dut.m_axi_awvalid) and read(dut.m_axi_awready):
                self.count += 1


async def let_one_out(env, bursts):
    """Open the held address channel for one cycle, so exactly one record is written"""
    before = bursts.count
    env.host.ram.aw_channel.set_pause_generator(itertools.chain([False], itertools.repeat(True)))
    await env.clock.cycles(100)
    env.host.ram.aw_channel.clear_pause_generator()
    env.host.ram.aw_channel.pause = True
    assert bursts.count == before + 1, f"{bursts.count - before} ring bursts in one opening"


async def fill_ring_whole(rig, session=3, exchanges=10):
    """Fill the host interface as fill_ring does, then let single records out until none waits"""
    env = rig.env
    accepted = await fill_ring(rig, session, exchanges)
    bursts = BurstCounter(env)
    for _ in range(exchanges):
        if accepted == exchanges:
            break
        await let_one_out(env, bursts)
        accepted = await settle_counter(env, "HOST_EXCHANGES")
    assert accepted == exchanges, f"{accepted} of {exchanges} filler records accepted"
    env.log(f"host interface full with no record waiting, {bursts.count} records let out")
    return accepted, bursts


async def send_within(env, source, item, cycles):
    """Offer an event and wait up to a number of cycles; returns the done event and the wait"""
    done = await source.send(item, wait=False)
    start = env.clock.now()
    while not done.is_set() and env.clock.now() - start < cycles:
        await env.clock.cycles(1)
    return done, env.clock.now() - start


class Exchange:
    """One peer frame of a burst, our acknowledgment and the peer's stamps"""

    def __init__(self, token):
        self.token = token
        self.rx = None
        self.tx = None
        self.ack_tag = None
        self.rx_done = None
        self.taken = None
        self.follow_up = None


class Burst:
    """The peer of one initiator burst, driven a step at a time by the test"""

    def __init__(self, rig, session, exchanges):
        self.rig = rig
        self.env = rig.env
        self.session = session
        self.exchanges = exchanges
        self.peer_token = 0
        self.live = Event()
        self.ended = []

    async def start(self):
        await start_session(self.rig, self.session,
                            sessions.Session(exchanges=self.exchanges, role=1), self._request)
        await self.live.wait()

    async def _request(self, request):
        env = self.env
        if request.role != 1:
            self.rig.error(f"session {self.session} sent a responder request")
            return
        tag = self.rig.tags.take()
        await env.phy.tx_event(tag, self.rig.bw, 0, self.rig.rng.randrange(2352))
        await env.clock.cycles(40)
        await env.mac.txd.send(TxDone(self.session, request.token, tag, 0, 0))
        env.log(f"burst request {request.token} of session {self.session} acknowledged")
        self.live.set()

    def _next_token(self):
        self.peer_token = ex.next_token(self.peer_token)
        return self.peer_token

    async def frame(self, follow_up=None, limit=None):
        """Measure a peer frame and offer its RX event, with the follow-up of an earlier one

        With a limit the RX event is offered and waited for at most that many
        cycles, and the measurement is not waited for.
        """
        env = self.env
        rig = self.rig
        xchg = Exchange(self._next_token())
        channel = channels.single_path(3.0, n_fft=64, bw_mhz=20, chains=2, snr_db=30,
                                       seed=1000 * self.session + xchg.token)
        tag = rig.tags.take()
        phase = rig.rng.randrange(2352)
        rx_event = await env.phy.rx_event(tag, rig.bw, 0, channel.chains,
                                          rig.rng.randrange(-40, 40), 0, phase)
        await env.phy.cfo(tag, channel.cfo_hz)
        stamp, epoch = env.stamp(rx_event.cycle)
        xchg.rx = rig.predict(channel, rx_event, tbm.ts_add(stamp, phase), epoch)
        assert xchg.rx.status == "MEAS_DONE", f"frame {xchg.token}: model gives {xchg.rx.status}"
        finished = await measurements_finished(env.host)
        await env.clock.cycles(3)
        tones = cocotb.start_soon(env.phy.measurement(tag, channel))
        event = RxEvent(self.session, xchg.token, tag, 1)
        if follow_up is not None:
            event.fu_valid = 1
            event.fu_token = follow_up.token
            event.fu_ta, event.fu_tb = follow_up.follow_up
        text = f" with the follow-up of {follow_up.token}" if follow_up is not None else ""
        if limit is None:
            await env.mac.rx.send(event)
            xchg.taken = env.mac.rx.sent[-1][0]
            await tones
            await wait_measurements(env, finished + 1)
            env.log(f"frame {xchg.token}{text} taken and measured")
        else:
            xchg.rx_done, waited = await send_within(env, env.mac.rx, event, limit)
            await tones
            state = "taken" if xchg.rx_done.is_set() else "not taken"
            env.log(f"frame {xchg.token}{text} {state} after {waited} cycles")
        return xchg

    async def acknowledge(self, xchg, send=True):
        """Our acknowledgment of a frame leaves (the ToD), and its TX-done follows unless held"""
        env = self.env
        rig = self.rig
        xchg.ack_tag = rig.tags.take()
        chain = rig.rng.randrange(2)
        phase = rig.rng.randrange(2352)
        tx_event = await env.phy.tx_event(xchg.ack_tag, rig.bw, chain, phase)
        stamp, epoch = env.stamp(tx_event.cycle)
        tod = tbm.tod(stamp, phase, rig.config.tx_cal[4 * chain + rig.bw])
        xchg.tx = ex.Stamp("MEAS_TX", tod, epoch)
        self._peer_stamps(xchg)
        if send:
            await self.send_ack(xchg)

    async def send_ack(self, xchg, limit=None):
        item = TxDone(self.session, xchg.token, xchg.ack_tag, 1, 3)
        if limit is None:
            await self.env.mac.txd.send(item)
            return True
        done, _ = await send_within(self.env, self.env.mac.txd, item, limit)
        return done.is_set()

    def _peer_stamps(self, xchg):
        """The peer's t1 and t4 that give the exchange a true RTT of 1 to 2,600 ns"""
        rng = self.rig.rng
        t1 = rng.randrange(1 << 48)
        local = tbm.ts_diff(xchg.tx.stamp, xchg.rx.stamp)
        local = local - (1 << 48) if local >= 1 << 47 else local
        correction = rtt.shift_round(local * xchg.rx.cfo_hz * self.rig.config.carrier_recip,
                                     rtt.RECIP_SHIFT)
        t4 = (t1 + local + correction + rng.randrange(1_000, 2_600_000)) % (1 << 48)
        xchg.follow_up = (t1, t4)

    def expect_complete(self, xchg):
        """The model's record of an exchange with both joins good and its follow-up"""
        t1, t4 = xchg.follow_up
        thresholds = self.rig.config.thresholds
        flag = rtt.floor_answer(t1, xchg.rx.stamp, xchg.tx.stamp, t4, xchg.rx.cfo_hz,
                                self.rig.config.carrier_recip, True, thresholds.rtt_floor_en,
                                thresholds.rtt_floor)
        fields = ex.initiator_record(self.session, xchg.token, xchg.rx, xchg.tx, xchg.follow_up,
                                     burst_seq=1, floor_flag=flag)
        assert fields["status"] == ex.XST["XST_COMPLETE"], f"frame {xchg.token} does not join"
        self.rig.scoreboard.expect(fields)
        self.ended.append((t1, fields["t2"], fields["t3"], t4, xchg.rx.cfo_hz, True,
                           xchg.rx.causes))

    def expect_timeout(self, xchg):
        """The model's record of an exchange with its follow-up whose t3 never came"""
        missing = ex.Stamp("MEAS_NONE")
        fields = ex.initiator_record(self.session, xchg.token, xchg.rx, missing, xchg.follow_up,
                                     burst_seq=1, status="XST_TIMEOUT")
        self.rig.scoreboard.expect(fields)
        self.ended.append((fields["t1"], fields["t2"], 0, fields["t4"], xchg.rx.cfo_hz, False,
                           xchg.rx.causes))

    async def report(self, xchg, limit=None):
        """A report-only event with the follow-up of a frame"""
        event = RxEvent(self.session, self._next_token(), 0, 2, 1, xchg.token, *xchg.follow_up)
        if limit is None:
            await self.env.mac.rx.send(event)
            return True
        done, waited = await send_within(self.env, self.env.mac.rx, event, limit)
        self.env.log(f"report of {xchg.token} {'taken' if done.is_set() else 'not taken'} "
                     f"after {waited} cycles")
        return done.is_set()

    async def finish(self):
        """Every record and the summary, checked against the model"""
        rig = self.rig
        await rig.drain(summaries=1)
        rig.scoreboard.check()
        assert len(rig.summaries) == 1, f"{len(rig.summaries)} burst summaries"
        check_summary(self.env, SimpleNamespace(ended=self.ended), rig.summaries[0][1],
                      rig.config, self.session)


class TimedResponder:
    """A responder session whose requests are never answered, so each exchange times out

    The end of each exchange is seen as the cycle the session's next request
    is taken.
    """

    def __init__(self, rig, session, exchanges):
        self.rig = rig
        self.session = session
        self.exchanges = exchanges
        self.model = SessionModel(session, exchanges=exchanges, retry_limit=0, num_bursts=1)
        self.cycles = []

    async def start(self):
        self.model.start()
        await start_session(self.rig, self.session,
                            sessions.Session(exchanges=self.exchanges, retry_limit=0),
                            self._request)

    async def _request(self, request):
        expected = self.rig.check_request(self.model, request)
        self.cycles.append(request.cycle)
        self.rig.env.log(f"session {self.session} request {request.token} in cycle "
                         f"{request.cycle}")
        self.rig.scoreboard.expect(ex.timeout_record(self.session, request.token,
                                                     burst_seq=expected.burst_seq))
        self.model.outcome_next(None)

    async def wait_requests(self, count, limit):
        start = self.rig.env.clock.now()
        while len(self.cycles) < count and self.rig.env.clock.now() - start < limit:
            await self.rig.env.clock.cycles(10)
        return len(self.cycles) >= count

    def lateness(self, timeout, tick):
        """Failures of the gaps between requests against the bound of each end"""
        allowed = latest_end(timeout) + OPEN_SLACK + tick + DISPATCH_SLACK
        gaps = [b - a for a, b in zip(self.cycles, self.cycles[1:])]
        self.rig.env.log(f"session {self.session}: gaps between requests {gaps}, "
                         f"{allowed} allowed")
        failures = []
        if len(self.cycles) < self.exchanges:
            failures.append(f"session {self.session}: {len(self.cycles)} of {self.exchanges} "
                            f"requests while the ring was held")
        for index, gap in enumerate(gaps):
            if gap > allowed:
                failures.append(f"session {self.session}: exchange {index + 1} ended at least "
                                f"{gap - OPEN_SLACK - tick - DISPATCH_SLACK} cycles after its "
                                f"stamp, {latest_end(timeout)} allowed")
        return allowed, failures


async def check_ring_held(env, accepted):
    now = await env.host.counter("HOST_EXCHANGES")
    assert now == accepted, f"{now - accepted} records accepted while the ring was held"


async def wait_rx_ready(env, limit):
    """Cycles until mac_rx_ready is high, which it is not while a frame waits for its lane"""
    for cycle in range(limit):
        await env.clock.edge()
        await ReadOnly()
        if read(env.dut.mac_rx_ready):
            return cycle
    raise AssertionError(f"mac_rx_ready low for {limit} cycles")


async def rx_ready_low(env, cycles):
    """Cycles out of the given count in which mac_rx_ready is low"""
    low = 0
    for _ in range(cycles):
        await env.clock.edge()
        await ReadOnly()
        low += 0 if read(env.dut.mac_rx_ready) else 1
    return low


async def timeout_ring_held(env):
    """A timeout at the least XCHG_TIMEOUT while a peer frame waits for an undelivered lane

    The ring's write address channel is held and the host interface is
    filled with failed exchanges. An initiator burst then completes its
    first two exchanges, whose records cannot be delivered, so both lanes
    stay taken and the third peer frame must wait. With XCHG_TIMEOUT at 0
    (G = 2, the end due at most 352 cycles after the stamp), a responder
    session of three exchanges is started and never answered.

    The ends of its first two exchanges are timed, each observed as the
    cycle in which the MAC takes the session's next request, because the timeout gives
    OUT_NEXT and the scheduler places the session one tick (100 cycles)
    ahead. The stamp is no earlier than the request of the exchange. The
    gap between two requests may therefore exceed the bound by at most 20
    cycles for the open to issue, one tick, and 44 cycles for the wheel's
    walk and dispatch. The ring stays held for at least 6,000 cycles after
    the third frame, and then every record (filler, timeouts, the three
    initiator exchanges with their four stamps) and the summary must match
    the model.
    """
    rig = await setup(env)
    accepted = await fill_ring(rig)
    burst = Burst(rig, 10, exchanges=3)
    await burst.start()

    # two exchanges whose records stay in the matcher
    first = await burst.frame()
    await burst.acknowledge(first)
    await env.clock.cycles(300)
    second = await burst.frame(first)
    burst.expect_complete(first)
    await burst.acknowledge(second)
    await env.clock.cycles(300)

    # the third frame finds both lanes waiting for delivery
    third = await burst.frame(second, limit=200)
    burst.expect_complete(second)
    held_from = env.clock.now()
    low = await rx_ready_low(env, 100)
    env.log(f"mac_rx_ready low in {low} of 100 cycles after the third frame")

    # least timeout, and a responder that never hears back
    await env.host.write32(regs.XCHG_TIMEOUT, LEAST_TIMEOUT)
    responder = TimedResponder(rig, 5, exchanges=3)
    await responder.start()
    allowed = latest_end(LEAST_TIMEOUT) + OPEN_SLACK + TICK + DISPATCH_SLACK
    await responder.wait_requests(3, 3 * allowed + 500)
    await env.clock.cycles(allowed)
    await env.host.write32(regs.XCHG_TIMEOUT, WORKING_TIMEOUT)
    _, failures = responder.lateness(LEAST_TIMEOUT, TICK)

    # hold on, then let the ring go
    while env.clock.now() - held_from < 6000:
        await env.clock.cycles(100)
    await check_ring_held(env, accepted)
    third_taken = third.rx_done.is_set()
    env.log(f"ring released after {env.clock.now() - held_from} cycles")
    hold_ring(env, False)

    # the third exchange goes on once a lane is delivered
    await third.rx_done.wait()
    waited = await wait_rx_ready(env, 20000)
    env.log(f"RX port ready again {waited} cycles after the release")
    await env.clock.cycles(100)
    await burst.acknowledge(third)
    await env.clock.cycles(300)
    await burst.report(third)
    burst.expect_complete(third)
    await burst.finish()
    assert not rig.errors, f"{len(rig.errors)} request errors, first: {rig.errors[0]}"
    rig.stop()
    await check_settled(env)
    env.log(f"third frame taken before the release: {third_taken}")
    assert not failures, f"{len(failures)} late timeouts, first: {failures[0]}"


async def timeout_ring_held_responder(env):
    """A timeout at the least XCHG_TIMEOUT with the ring held and no initiator burst

    The ring's write address channel is held and the host interface is
    filled with failed exchanges, so no record can be delivered. With
    XCHG_TIMEOUT at 0, a responder session of three exchanges is started
    and never answered. The ends of the first two are timed by the next
    request of the session, as in timeout_ring_held, which adds at most 20 + 100 + 44
    cycles to the bound of 352. After at least 5,000 cycles the ring is
    released, and every record must match the model (the three exchanges
    XST_TIMEOUT with no stamps).
    """
    rig = await setup(env)
    accepted = await fill_ring(rig)
    held_from = env.clock.now()
    await env.host.write32(regs.XCHG_TIMEOUT, LEAST_TIMEOUT)
    responder = TimedResponder(rig, 5, exchanges=3)
    await responder.start()
    allowed = latest_end(LEAST_TIMEOUT) + OPEN_SLACK + TICK + DISPATCH_SLACK
    await responder.wait_requests(3, 3 * allowed + 500)
    await env.clock.cycles(allowed)
    await env.host.write32(regs.XCHG_TIMEOUT, WORKING_TIMEOUT)
    _, failures = responder.lateness(LEAST_TIMEOUT, TICK)
    while env.clock.now() - held_from < 5000:
        await env.clock.cycles(100)
    await check_ring_held(env, accepted)
    hold_ring(env, False)
    await rig.drain()
    rig.scoreboard.check()
    assert not rig.errors, f"{len(rig.errors)} request errors, first: {rig.errors[0]}"
    rig.stop()
    await check_settled(env)
    assert not failures, f"{len(failures)} late timeouts, first: {failures[0]}"


async def followed_exchange_not_dropped(env):
    """An exchange whose follow-up came before its own t3 is not dropped by a third frame

    The TX-done of our acknowledgment of the first frame is held back, so
    the second frame brings the first exchange's follow-up while that
    exchange still waits for t3. The third frame carries no report, so
    two exchanges are open, the older with its follow-up. The first
    exchange must not end XST_NO_REPORT. Once its TX-done is sent it ends
    XST_COMPLETE with the four stamps the model gives, and the third frame
    then takes its lane. The reports of the second and third exchanges
    come in report-only events, and every record and the summary must match
    the model.
    """
    rig = await setup(env)
    burst = Burst(rig, 12, exchanges=3)
    await burst.start()

    # the first exchange's t3 stays out
    first = await burst.frame()
    await burst.acknowledge(first, send=False)
    await env.clock.cycles(300)
    second = await burst.frame(first)
    burst.expect_complete(first)
    await burst.acknowledge(second)
    await env.clock.cycles(300)

    # no report of the second exchange, so two exchanges are open
    third = await burst.frame(limit=300)
    low = await rx_ready_low(env, 100)
    env.log(f"mac_rx_ready low in {low} of 100 cycles after the third frame")
    assert await burst.send_ack(first, limit=2000), "TX-done of the first exchange not taken"
    env.log("TX-done of the first exchange sent")
    await third.rx_done.wait()
    waited = await wait_rx_ready(env, 20000)
    env.log(f"RX port ready again {waited} cycles after that TX-done")
    await env.clock.cycles(100)
    await burst.acknowledge(third)
    await env.clock.cycles(300)

    # the missing report after all, then the last
    await burst.report(second)
    burst.expect_complete(second)
    await env.clock.cycles(100)
    await burst.report(third)
    burst.expect_complete(third)
    await burst.finish()
    assert not rig.errors, f"{len(rig.errors)} request errors, first: {rig.errors[0]}"
    rig.stop()
    await check_settled(env)


async def finish_on_held_lane(env, rig, burst, frame, name, accepted):
    """Check that a frame, its acknowledgment and its report are each taken within 2,000 cycles
    while the ring is still held, then release the ring and finish the burst."""
    failures = []
    if not frame.rx_done.is_set():
        failures.append(f"the {name} frame was not taken within 2,000 cycles")
    await burst.acknowledge(frame, send=False)
    if not await burst.send_ack(frame, limit=2000):
        failures.append(f"the TX-done of the {name} frame was not taken within 2,000 cycles")
    await env.clock.cycles(300)
    if not await burst.report(frame, limit=2000):
        failures.append(f"the report of the {name} exchange was not taken within 2,000 cycles")
    burst.expect_complete(frame)
    await env.clock.cycles(500)
    await check_ring_held(env, accepted)
    hold_ring(env, False)
    env.log("ring released")
    await burst.finish()
    assert not rig.errors, f"{len(rig.errors)} request errors, first: {rig.errors[0]}"
    rig.stop()
    await check_settled(env)
    assert not failures, f"{len(failures)} waits on the held lane, first: {failures[0]}"


async def frame_takes_free_lane(env):
    """A peer frame takes the free secondary lane while the primary's record is held

    The ring's write address channel is held and the host interface is
    filled with failed exchanges. The first exchange of a burst of two
    completes when the second frame brings its follow-up, and its record
    cannot be delivered, so the primary lane stays taken. The second frame
    must take the secondary lane at once. This is seen at the ports while
    the ring is still held: the TX-done of our acknowledgment of the second
    frame and the report-only event that completes the second exchange are
    each taken within 2,000 cycles. After the release both lanes retire and
    the burst ends, and every record and the summary must match the model,
    with every credit and reservation back.
    """
    rig = await setup(env)
    accepted = await fill_ring(rig)
    burst = Burst(rig, 13, exchanges=2)
    await burst.start()

    first = await burst.frame()
    await burst.acknowledge(first)
    await env.clock.cycles(300)

    # the primary's record cannot leave
    second = await burst.frame(first, limit=2000)
    burst.expect_complete(first)
    await finish_on_held_lane(env, rig, burst, second, "second", accepted)


async def frame_takes_delivered_lane(env):
    """A peer frame takes the secondary lane, delivered, while the primary's record is held

    The ring's write address channel is held, and the host interface is
    filled until it has no room and no record waits at the matcher's port.
    The first two frames of a burst of three open exchanges in both lanes
    with no follow-ups. The ring is opened for exactly one burst, so there
    is room for one record, and a report-only event completes the second
    exchange, whose record takes that room. A second report then completes
    the first exchange, whose record cannot be delivered. The third frame
    finds the primary lane held and the secondary delivered, and must take
    the secondary at once. This is seen at the ports while the ring is
    still held: the third frame, the TX-done of our acknowledgment and the
    report that completes the third exchange are each taken within 2,000
    cycles. After the release every record and the summary must match the
    model, with every credit and reservation back.
    """
    rig = await setup(env)
    accepted, bursts = await fill_ring_whole(rig)
    burst = Burst(rig, 14, exchanges=3)
    await burst.start()

    # both lanes open, neither with a report
    first = await burst.frame()
    await burst.acknowledge(first)
    await env.clock.cycles(300)
    second = await burst.frame()
    await burst.acknowledge(second)
    await env.clock.cycles(300)

    # room for the secondary's record only
    await let_one_out(env, bursts)
    await burst.report(second)
    burst.expect_complete(second)
    now = await settle_counter(env, "HOST_EXCHANGES")
    assert now == accepted + 1, f"{now - accepted} records accepted for one place"
    accepted = now

    # the primary's record stays in the matcher
    await burst.report(first)
    burst.expect_complete(first)
    await env.clock.cycles(500)
    await check_ring_held(env, accepted)

    third = await burst.frame(limit=2000)
    await finish_on_held_lane(env, rig, burst, third, "third", accepted)


async def followed_exchange_timeout(env):
    """An exchange with its follow-up whose t3 never comes ends XST_TIMEOUT, not dropped

    As in followed_exchange_not_dropped, but the TX-done of our
    acknowledgment of the first frame never comes, with XCHG_TIMEOUT at
    20,000 cycles. The third frame, with no report, finds two exchanges
    open, the older with its follow-up. The first exchange must end
    XST_TIMEOUT with t1 and t4 from the follow-up, t2 from its RX answer and
    t3 at 0, as the model gives it, and the third frame then takes its lane.
    Every record and the summary (one exchange dropped) must match the
    model.

    The end is timed by mac_rx_ready, which stays low while the third frame
    waits for a lane. It must rise more than 20,000 cycles after the first
    frame was taken, because the stamp comes no earlier, and at most
    21,108 cycles (G = 8) plus 20 for the open and 300 for the delivery of
    the record that frees the lane.
    """
    timeout = 20000
    rig = await setup(env, xchg_timeout=timeout)
    burst = Burst(rig, 15, exchanges=3)
    await burst.start()

    # the first exchange never gets its t3
    first = await burst.frame()
    await burst.acknowledge(first, send=False)
    await env.clock.cycles(300)
    second = await burst.frame(first)
    burst.expect_timeout(first)
    await burst.acknowledge(second)
    await env.clock.cycles(300)

    # two exchanges open until the first times out
    third = await burst.frame(limit=300)
    await third.rx_done.wait()
    await env.clock.cycles(300)
    waited = await wait_rx_ready(env, 40000)
    age = env.clock.now() - first.taken
    allowed = latest_end(timeout) + OPEN_SLACK + DELIVERY_SLACK
    env.log(f"RX port ready again {waited} cycles after the third frame was taken, "
            f"{age} after the first frame, {timeout + 1} to {allowed} allowed")
    failures = []
    if not timeout < age <= allowed:
        failures.append(f"the third frame left its register {age} cycles after the first "
                        f"frame, {timeout + 1} to {allowed} allowed")
    await burst.acknowledge(third)
    await env.clock.cycles(300)
    await burst.report(second)
    burst.expect_complete(second)
    await env.clock.cycles(100)
    await burst.report(third)
    burst.expect_complete(third)
    await burst.finish()
    assert not rig.errors, f"{len(rig.errors)} request errors, first: {rig.errors[0]}"
    rig.stop()
    await check_settled(env)
    assert not failures, failures[0]
