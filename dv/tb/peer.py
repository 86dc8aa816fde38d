"""MAC and PHY peer for responder exchanges"""

import random

import cocotb
from cocotb.triggers import Lock

from swrmodel import exchange as ex
from swrmodel import rtt
from swrmodel import timebase as tbm
from swrmodel.sched import SessionModel

from .mac import RxEvent, TxDone
from .meastests import Tags


async def measurements_finished(host):
    """Measurements that left the path with a result, valid or not"""
    return await host.counter("MEAS_DONE") + await host.counter("MEAS_INVALID")


async def wait_measurements(env, count, limit=200000, step=200):
    for _ in range(limit // step):
        if await measurements_finished(env.host) >= count:
            return
        await env.clock.cycles(step)
    raise AssertionError(f"measurement count did not reach {count}")


class ResponderPeer:
    """Answers every send request like the MAC and the PHY would

    For each request it sends our frame (a TX start event and, later, the
    TX-done) and the peer's acknowledgment (an RX start event, its CFO and
    tones, and the RX event), in an order drawn from the seed. The RX
    event's coarse index, timing offset and phase are the channel's own
    when it carries them, and otherwise drawn from the seed. The session
    model says what each request must carry, and the measurement model
    what its record must hold.
    """

    def __init__(self, env, config, predict, channel_for, bw, tone_map=0, seed=1,
                 scoreboard=None, ack=lambda request: 0, tags=None, hook=None, after_tx=None,
                 lose=None, place_rx=None, before_rx=None, settle=None, txd_first=False):
        self.env = env
        self.config = config
        self.predict = predict  # (channel, rx_event, t_base, epoch) -> Stamp
        self.channel_for = channel_for  # request -> channel
        self.bw = bw
        self.tone_map = tone_map
        self.rng = random.Random(seed)
        self.scoreboard = scoreboard or ex.Scoreboard(env.log)
        self.ack = ack  # request -> TX-done status
        self.tags = tags or Tags()
        self.hook = hook  # awaited with the request before our frame leaves
        self.after_tx = after_tx  # awaited with the request once our frame has left
        self.lose = lose  # request -> True when the acknowledgment never arrives
        self.place_rx = place_rx  # (request, tx, channel, toff) -> place function of the RX event
        self.before_rx = before_rx  # awaited with the request and the MAC's RX event before it
        self.settle = settle  # awaited with the request and the measurement count instead
        self.txd_first = txd_first  # TX-done always before the acknowledgment's tones
        self.models = {}
        self.requests = 0
        self.errors = []
        self.tasks = []
        # one measurement in the path at a time, as a PHY with one peer at a time delivers
        self.path = Lock()
        self.coarse = (-40, 40)
        self.toff = (-300, 300)

    def add_session(self, session, context):
        model = SessionModel(session, exchanges=context.exchanges,
                             retry_limit=context.retry_limit, num_bursts=context.num_bursts,
                             role=context.role, format=context.format)
        old = self.models.get(session)
        if old is not None:
            model.token = old.token
        model.start()
        self.models[session] = model
        return model

    def start(self):
        self.loop = cocotb.start_soon(self._loop())

    def stop(self):
        """Forget every exchange, as a reset of the block does"""
        self.loop.cancel()
        for task in self.tasks:
            if not task.done():
                task.cancel()

    async def _loop(self):
        while True:
            request = await self.env.mac.requests.queue.get()
            self.requests += 1
            expected = self._check_request(request)
            self.tasks.append(cocotb.start_soon(self.exchange(request, expected)))

    def _error(self, text):
        self.errors.append(text)
        self.env.log(text)

    def _check_request(self, request):
        model = self.models.get(request.session)
        if model is None or not model.running:
            self._error(f"request of session {request.session} that is not running")
            return None
        expected = model.request()
        seen = (request.token, request.role, request.format, request.fu_valid)
        wanted = (expected.token, expected.role, expected.format, expected.fu_valid)
        if expected.fu_valid:
            seen += (request.fu_token, request.fu_t1, request.fu_t4)
            wanted += (expected.fu_token, expected.fu_t1, expected.fu_t4)
        if seen != wanted:
            text = (f"session {request.session}: request (token, role, format, follow-up) "
                    f"{seen}, expected {wanted}")
            if request.fu_valid and not expected.fu_valid:
                turnaround = (request.fu_t4 - request.fu_t1) % tbm.TS_MOD
                text += f", stamps of token {request.fu_token} with t4 - t1 = {turnaround:#x} ps"
            self._error(text)
        return expected

    async def exchange(self, request, expected):
        if expected is None:
            return
        env = self.env
        rng = self.rng
        model = self.models[request.session]
        retries = model.retry_limit - expected.retries_left
        chain = rng.randrange(2)
        phase = rng.randrange(2352)
        tx_tag = self.tags.take()
        aborted = False
        if self.hook is not None:
            aborted = bool(await self.hook(request))
        if aborted:
            # the host ended the exchange before any of its events, which now come late
            model.abort()
            self.scoreboard.expect(ex.failed_record(request.session, request.token,
                                                    retries=retries,
                                                    burst_seq=expected.burst_seq,
                                                    status="XST_ABORTED"))
        tx_event = await env.phy.tx_event(tx_tag, self.bw, chain, phase)
        status = self.ack(request)
        stamp, epoch = env.stamp(tx_event.cycle)
        tx_cal = self.config.tx_cal[4 * chain + self.bw]
        tx = ex.Stamp("MEAS_TX", tbm.tod(stamp, phase, tx_cal), epoch)
        if self.after_tx is not None:
            await self.after_tx(request)
        if status != 0 and not aborted:
            if expected.retries_left > 0:
                model.outcome_retry()
            else:
                self.scoreboard.expect(ex.failed_record(request.session, request.token,
                                                        retries=retries,
                                                        burst_seq=expected.burst_seq))
                model.outcome_next(None)
            await env.clock.cycles(rng.randrange(10, 200))
            await env.mac.txd.send(TxDone(request.session, request.token, tx_tag, 0, status))
            return

        # the acknowledgment arrives some microseconds later
        await env.clock.cycles(rng.randrange(20, 400))
        if not aborted and self.lose is not None and self.lose(request):
            # our frame was acknowledged but the response never comes
            fields = ex.timeout_record(request.session, request.token, tx, retries=retries,
                                       burst_seq=expected.burst_seq)
            self.scoreboard.expect(fields)
            model.outcome_next(None)
            await env.mac.txd.send(TxDone(request.session, request.token, tx_tag, 0, 0))
            return
        # the TX-done goes first when others wait for the path, so our frame's
        # entry is claimed long before sixteen newer frames could reuse it
        early = self.txd_first or self.path.locked() or rng.random() < 0.5
        if early:
            await env.mac.txd.send(TxDone(request.session, request.token, tx_tag, 0, 0))
        async with self.path:
            await self._acknowledgment(request, expected, model, tx, tx_tag, retries, aborted,
                                       early)

    async def _acknowledgment(self, request, expected, model, tx, tx_tag, retries, aborted,
                              early):
        env = self.env
        rng = self.rng
        finished = await measurements_finished(env.host)
        channel = self.channel_for(request)
        rx_tag = self.tags.take()
        if channel.coarse is None:
            coarse = rng.randrange(*self.coarse)
            toff = rng.randrange(*self.toff)
            rx_phase = rng.randrange(2352)
        else:
            # take the channel's own offsets, which do not depend on the exchange timing
            coarse, toff, rx_phase = channel.coarse, channel.toff, channel.rx_phase
        tone_map = self.tone_map(request) if callable(self.tone_map) else self.tone_map
        place = None
        if self.place_rx is not None:
            place = self.place_rx(request, tx, channel, toff)
        rx_event = await env.phy.rx_event(rx_tag, self.bw, tone_map, channel.chains,
                                          coarse, toff, rx_phase, place=place)
        rx_phase = rx_event.phase
        await env.phy.cfo(rx_tag, channel.cfo_hz)
        rx_stamp, rx_epoch = env.stamp(rx_event.cycle)
        rx = self.predict(channel, rx_event, tbm.ts_add(rx_stamp, rx_phase), rx_epoch)
        if not aborted:
            fields = ex.responder_record(request.session, request.token, tx, rx,
                                         retries=retries, burst_seq=expected.burst_seq)
            self.scoreboard.expect(fields)
            complete = fields["status"] == ex.XST["XST_COMPLETE"]
            model.outcome_next((request.token, fields["t1"], fields["t4"]) if complete else None)
        await env.clock.cycles(3)

        # tones, TX-done and RX event in a seeded order
        tones = cocotb.start_soon(env.phy.measurement(rx_tag, channel))
        rxe = RxEvent(request.session, request.token, rx_tag, 0)
        if early:
            if self.before_rx is not None:
                await self.before_rx(request, rxe)
            await env.mac.rx.send(rxe)
        elif rng.random() < 0.5:
            await env.mac.txd.send(TxDone(request.session, request.token, tx_tag, 0, 0))
            await env.mac.rx.send(rxe)
        else:
            await env.mac.rx.send(rxe)
            await env.mac.txd.send(TxDone(request.session, request.token, tx_tag, 0, 0))
        await tones
        if self.settle is not None:
            await self.settle(request, finished)
        else:
            await wait_measurements(env, finished + 1)


class InitiatorPeer:
    """The far end of an initiator burst (AP-full)

    On a burst request it acknowledges our frame, then sends the burst's
    ranging frames. Each carries the follow-up of the previous exchange
    (its own t1 and t4), and a report-only event carries the last one. We
    acknowledge every frame (TX-done kind 1, status 3).
    """

    def __init__(self, env, config, predict, channel_for, bw, exchanges, tone_map=0, seed=1,
                 scoreboard=None, tags=None, report_last=True, peer_tokens=None,
                 abort_at=None, on_abort=None, rtt_for=None, withhold=()):
        self.env = env
        self.config = config
        self.predict = predict
        self.channel_for = channel_for
        self.bw = bw
        self.exchanges = exchanges
        self.tone_map = tone_map
        self.rng = random.Random(seed)
        self.scoreboard = scoreboard or ex.Scoreboard(env.log)
        self.tags = tags or Tags()
        self.report_last = report_last
        self.peer_tokens = peer_tokens or {}
        self.requests = 0
        self.tasks = []
        # (t1, t2, t3, t4, cfo, stamps_valid, causes) of every exchange, in record order
        self.ended = []
        self.abort_at = abort_at  # exchange whose frame is in flight when the host aborts
        self.on_abort = on_abort  # awaited with the request and the frame's token
        self.rtt_for = rtt_for  # exchange index -> true RTT in ps
        self.withhold = set(withhold)  # frames sent without the report of the exchange before
        self.loop = None

    def start(self):
        self.loop = cocotb.start_soon(self._loop())

    def stop(self):
        if self.loop is not None:
            self.loop.cancel()
        for task in self.tasks:
            if not task.done():
                task.cancel()

    async def _loop(self):
        while True:
            request = await self.env.mac.requests.queue.get()
            self.requests += 1
            self.tasks.append(cocotb.start_soon(self.burst(request)))

    def _next_peer_token(self, session):
        token = ex.next_token(self.peer_tokens.get(session, 0))
        self.peer_tokens[session] = token
        return token

    async def burst(self, request):
        env = self.env
        rng = self.rng
        assert request.role == 1, f"session {request.session} sent a responder request"

        # our burst request leaves and is acknowledged
        tag = self.tags.take()
        await env.phy.tx_event(tag, self.bw, 0, rng.randrange(2352))
        await env.clock.cycles(rng.randrange(20, 100))
        await env.mac.txd.send(TxDone(request.session, request.token, tag, 0, 0))

        previous = None
        for index in range(self.exchanges):
            await env.clock.cycles(rng.randrange(200, 600))
            token = self._next_peer_token(request.session)
            channel = self.channel_for(request)
            rx_tag = self.tags.take()
            phase = rng.randrange(2352)
            coarse = rng.randrange(-40, 40)
            rx_event = await env.phy.rx_event(rx_tag, self.bw, self.tone_map, channel.chains,
                                              coarse, 0, phase)
            await env.phy.cfo(rx_tag, channel.cfo_hz)
            stamp, epoch = env.stamp(rx_event.cycle)
            rx = self.predict(channel, rx_event, tbm.ts_add(stamp, phase), epoch)
            finished = await self._finished()
            await env.clock.cycles(3)
            tones = cocotb.start_soon(env.phy.measurement(rx_tag, channel))
            event = RxEvent(request.session, token, rx_tag, 1)
            if previous is not None and index in self.withhold:
                # that report never comes, so its exchange ends without one
                if previous[1] is not None:
                    status = "XST_ABORTED" if index + 1 == self.abort_at else None
                    self._expect_unreported(request, previous[1], status)
            elif previous is not None:
                event.fu_valid, event.fu_token, event.fu_ta, event.fu_tb = previous[0]
                if previous[1] is not None:
                    self._expect(request, previous[1], previous[0])
            await env.mac.rx.send(event)
            if index + 1 == self.abort_at:
                # the host aborts while this frame is measured and not yet acknowledged
                await self.on_abort(request, token)
                fields = ex.failed_record(request.session, token, role=1, burst_seq=1,
                                          status="XST_ABORTED")
                self.scoreboard.expect(fields)
                self.ended.append((0, 0, 0, 0, rx.cfo_hz, False, 0))
                await tones
                return

            # our acknowledgment of the peer frame
            await env.clock.cycles(rng.randrange(5, 40))
            ack_tag = self.tags.take()
            ack_chain = rng.randrange(2)
            ack_phase = rng.randrange(2352)
            tx_event = await env.phy.tx_event(ack_tag, self.bw, ack_chain, ack_phase)
            tx_stamp, tx_epoch = env.stamp(tx_event.cycle)
            tod = tbm.tod(tx_stamp, ack_phase, self.config.tx_cal[4 * ack_chain + self.bw])
            tx = ex.Stamp("MEAS_TX", tod, tx_epoch)
            held = (token, rx, tx, request)
            if ex.join_status(tx.status, rx.status, tx.epoch, rx.epoch) != "XST_COMPLETE":
                # ends at its joins, so its follow-up will find nothing
                fields = ex.initiator_record(request.session, token, rx, tx, None)
                fields["burst_seq"] = 1
                self.scoreboard.expect(fields)
                self.ended.append((0, fields["t2"], fields["t3"], 0, rx.cfo_hz, False, rx.causes))
                held = None
            await tones
            await env.mac.txd.send(TxDone(request.session, token, ack_tag, 1, 3))

            # wait for the measurement so the follow-up always finds the joins answered
            await self._wait_finished(finished + 1)

            # the peer's own stamps of this exchange, sent with its next frame
            # every other exchange has peer stamps that straddle the 48-bit wrap
            if rng.random() < 0.5:
                t1 = (1 << 48) - rng.randrange(1, 2_000_000)
            else:
                t1 = rng.randrange(1 << 48)
            if self.rtt_for is not None:
                true_rtt = self.rtt_for(index)
            else:
                true_rtt = rng.randrange(1_000, 2_600_000)
            t4 = (t1 + self._peer_interval(rx, tx, true_rtt)) % (1 << 48)
            previous = ((1, token, t1, t4), held)

        if previous is not None:
            if self.report_last:
                await env.clock.cycles(rng.randrange(200, 600))
                report = RxEvent(request.session, self._next_peer_token(request.session), 0, 2)
                report.fu_valid, report.fu_token, report.fu_ta, report.fu_tb = previous[0]
                if previous[1] is not None:
                    self._expect(request, previous[1], previous[0])
                await env.mac.rx.send(report)
            elif previous[1] is not None:
                self._expect_unreported(request, previous[1])

    def _expect_unreported(self, request, held, status=None):
        """Record of an exchange joined locally whose report never comes"""
        token, rx, tx, _ = held
        fields = ex.initiator_record(request.session, token, rx, tx, None, status=status)
        fields["burst_seq"] = 1
        self.scoreboard.expect(fields)
        self.ended.append((0, fields["t2"], fields["t3"], 0, rx.cfo_hz, False, rx.causes))

    async def _finished(self):
        return await measurements_finished(self.env.host)

    async def _wait_finished(self, count):
        await wait_measurements(self.env, count)
        await self.env.clock.cycles(200)

    def _peer_interval(self, rx, tx, true_rtt):
        """t4 - t1 that gives our stamps the wanted RTT, with the clock-ratio correction"""
        local = tbm.ts_diff(tx.stamp, rx.stamp) if rx.valid_rx and tx.valid_tx else 0
        local = local - (1 << 48) if local >= 1 << 47 else local
        correction = rtt.shift_round(local * rx.cfo_hz * self.config.carrier_recip,
                                     rtt.RECIP_SHIFT)
        return (local + correction + true_rtt) % (1 << 48)

    def _expect(self, request, held, follow_up):
        token, rx, tx, _ = held
        t1, t4 = follow_up[2], follow_up[3]
        complete = ex.join_status(tx.status, rx.status, tx.epoch, rx.epoch) == "XST_COMPLETE"
        thresholds = self.config.thresholds
        flag = rtt.floor_answer(t1, rx.stamp, tx.stamp, t4, rx.cfo_hz, self.config.carrier_recip,
                                complete, thresholds.rtt_floor_en, thresholds.rtt_floor)
        fields = ex.initiator_record(request.session, token, rx, tx, (t1, t4), floor_flag=flag)
        fields["burst_seq"] = 1
        self.scoreboard.expect(fields)
        self.ended.append((fields["t1"], fields["t2"], fields["t3"], fields["t4"], rx.cfo_hz,
                           fields["status"] == ex.XST["XST_COMPLETE"], rx.causes))
