"""MAC and PHY peer for responder exchanges"""

import random

import cocotb

from swrmodel import exchange as ex
from swrmodel import timebase as tbm

from .mac import RxEvent, TxDone
from .meastests import Tags


class ResponderPeer:
    """Answers every send request like the MAC and the PHY would

    For each request it sends our frame (a TX start event and, later, the
    TX-done) and the peer's acknowledgment (an RX start event, its CFO and
    tones, and the RX event), in an order drawn from the seed. It predicts
    the record and the follow-up stamps from the model.
    """

    def __init__(self, env, config, predict, channel_for, bw, tone_map=0, seed=1,
                 scoreboard=None, ack=lambda request: 0, tags=None, hook=None,
                 retry_limit=2, burst_seq=lambda request: 1):
        self.env = env
        self.config = config
        self.predict = predict  # (channel, rx_event) -> Stamp of the measurement
        self.channel_for = channel_for  # request -> channel or None
        self.bw = bw
        self.tone_map = tone_map
        self.rng = random.Random(seed)
        self.scoreboard = scoreboard or ex.Scoreboard(env.log)
        self.ack = ack  # request -> TX-done status
        self.tags = tags or Tags()
        self.follow_up = {}  # session -> expected (token, t1, t4) or None
        self.requests = 0
        self.errors = []
        self.tasks = []
        self.retries = {}
        self.hook = hook  # awaited with the request before our frame leaves
        self.retry_limit = retry_limit
        self.burst_seq = burst_seq

    def start(self):
        cocotb.start_soon(self._loop())

    async def _loop(self):
        while True:
            request = await self.env.mac.requests.queue.get()
            self.requests += 1
            self._check_follow_up(request)
            self.tasks.append(cocotb.start_soon(self.exchange(request)))

    def _check_follow_up(self, request):
        expected = self.follow_up.pop(request.session, None)
        seen = (request.fu_valid, request.fu_token, request.fu_t1, request.fu_t4) \
            if request.fu_valid else (0,)
        wanted = (1,) + expected if expected else (0,)
        if seen != wanted:
            self.errors.append(f"session {request.session} token {request.token}: follow-up "
                               f"{seen}, expected {wanted}")
            self.env.log(self.errors[-1])

    async def exchange(self, request):
        env = self.env
        rng = self.rng
        chain = rng.randrange(2)
        phase = rng.randrange(2352)
        tx_tag = self.tags.take()
        if self.hook is not None:
            await self.hook(request)
        tx_event = await env.phy.tx_event(tx_tag, self.bw, chain, phase)
        status = self.ack(request)
        stamp, epoch = env.stamp(tx_event.cycle)
        tx_cal = self.config.tx_cal[4 * chain + self.bw]
        tx = ex.Stamp("MEAS_TX", tbm.tod(stamp, phase, tx_cal), epoch)
        if status != 0:
            retries = self.retries.get(request.session, 0)
            if retries >= self.retry_limit:
                self.retries.pop(request.session, None)
                self.scoreboard.expect(ex.failed_record(request.session, request.token,
                                                        retries=retries,
                                                        burst_seq=self.burst_seq(request)))
            else:
                self.retries[request.session] = retries + 1
                # a re-send repeats the follow-up stamps of the request it replaces
                if request.fu_valid:
                    self.follow_up[request.session] = (request.fu_token, request.fu_t1,
                                                       request.fu_t4)
            await env.clock.cycles(rng.randrange(10, 200))
            await env.mac.txd.send(TxDone(request.session, request.token, tx_tag, 0, status))
            return

        # the acknowledgment arrives some microseconds later
        await env.clock.cycles(rng.randrange(20, 400))
        channel = self.channel_for(request)
        rx_tag = self.tags.take()
        coarse = rng.randrange(-40, 40)
        toff = rng.randrange(-300, 300)
        rx_phase = rng.randrange(2352)
        rx_event = await env.phy.rx_event(rx_tag, self.bw, self.tone_map, channel.chains,
                                          coarse, toff, rx_phase)
        await env.phy.cfo(rx_tag, channel.cfo_hz)
        rx_stamp, rx_epoch = env.stamp(rx_event.cycle)
        rx = self.predict(channel, rx_event, tbm.ts_add(rx_stamp, rx_phase), rx_epoch)
        retries = self.retries.pop(request.session, 0)
        fields = ex.responder_record(request.session, request.token, tx, rx, retries=retries,
                                     burst_seq=self.burst_seq(request))
        self.scoreboard.expect(fields)
        if fields["status"] == ex.XST["XST_COMPLETE"]:
            self.follow_up[request.session] = (request.token, fields["t1"], fields["t4"])
        await env.clock.cycles(3)

        # tones, TX-done and RX event in a seeded order
        tones = cocotb.start_soon(env.phy.measurement(rx_tag, channel))
        txd = TxDone(request.session, request.token, tx_tag, 0, 0)
        rxe = RxEvent(request.session, request.token, rx_tag, 0)
        if rng.random() < 0.5:
            await env.mac.txd.send(txd)
            await env.mac.rx.send(rxe)
        else:
            await env.mac.rx.send(rxe)
            await env.mac.txd.send(txd)
        await tones
