"""Host port and session aborts under held result space, reset and window hazards"""

import itertools

import cocotb
from cocotb.triggers import Event, ReadOnly, RisingEdge, Timer

from swrmodel import exchange as ex
from swrmodel.sched import SessionModel

from . import regs, sessions
from .exchtests import check_settled, check_summary, predictor
from .mac import TxDone
from .ringtests import STATUS_ERROR, STATUS_IDLE, RingMemory, wait_status
from .signals import has, read
from .timeouttests import Burst, setup, start_session

SST_ABORTED = 2
FIFO_RECORDS = 32
RESPONSE_LIMIT = 20000


class Access:
    """A host register access running on its own, watched from the test"""

    def __init__(self, env, coroutine):
        self.env = env
        self.start = env.clock.now()
        self.result = None
        self.end = None
        self.lost = False
        self.task = cocotb.start_soon(self._run(coroutine))

    async def _run(self, coroutine):
        try:
            self.result = await coroutine
        except AttributeError:
            # the bus model ends an access cut short by reset with no response
            self.lost = True
            return
        self.end = self.env.clock.now()

    @property
    def done(self):
        return self.end is not None

    async def wait(self, limit):
        """Cycles the access took, or None if it was not answered within the limit"""
        for _ in range(limit):
            if self.done:
                return self.end - self.start
            await self.env.clock.cycles(1)
        return self.end - self.start if self.done else None


def write_access(env, address, value):
    return Access(env, env.host.write(address, value))


def read_access(env, address):
    return Access(env, env.host.read(address))


class Filler:
    """A responder session whose every request fails at once with no retry

    Each request gets a TX event and a TX-done with no acknowledgment, so the
    exchange ends XST_FAILED and its record reaches the host interface
    without a measurement.
    """

    def __init__(self, rig, session, exchanges):
        self.rig = rig
        self.session = session
        self.exchanges = exchanges
        self.model = SessionModel(session, exchanges=exchanges, retry_limit=0, num_bursts=1)
        self.answered = []

    async def start(self):
        self.model.start()
        await start_session(self.rig, self.session,
                            sessions.Session(exchanges=self.exchanges, retry_limit=0),
                            self._request)

    async def _request(self, request):
        rig = self.rig
        env = rig.env
        expected = rig.check_request(self.model, request)
        tag = rig.tags.take()
        await env.phy.tx_event(tag, rig.bw, 0, rig.rng.randrange(2352))
        rig.scoreboard.expect(ex.failed_record(self.session, request.token,
                                               burst_seq=expected.burst_seq))
        self.model.outcome_next(None)
        await env.clock.cycles(20)
        await env.mac.txd.send(TxDone(self.session, request.token, tag, 0, 1))
        self.answered.append(request.token)

    async def wait_answered(self, count=None, limit=200):
        count = self.exchanges if count is None else count
        for _ in range(limit):
            if len(self.answered) >= count:
                return
            await self.rig.env.clock.cycles(200)
        raise AssertionError(f"{len(self.answered)} of {count} filler requests answered")


async def wait_space(env, value, limit=100):
    for _ in range(limit):
        space = await env.host.read32(regs.SPACE)
        if space == value:
            return space
        await env.clock.cycles(100)
    raise AssertionError(f"SPACE reads {space}, expected {value}")


async def req_valid_low(env, cycles):
    """Cycles out of the given count in which mac_req_valid is high"""
    high = 0
    for _ in range(cycles):
        await env.clock.sample()
        high += read(env.dut.mac_req_valid)
    return high


def refuse_requests(rig, session):
    async def handler(request):
        rig.error(f"request {request.token} of session {session}, which was aborted before")
    rig.handlers[session] = handler


async def abort_at_queue_head(env):
    """Abort of a session whose entry waits at the queue head for result space

    A filler session fills the ring of four slots (AP-full, never read) or
    the FIFO of 32 records (AP-lite), so SPACE reads 0. Two responder
    sessions are then started and both are queued, the first at the head.
    The abort of the second must be answered, and so must the abort of the
    first, whose entry is dropped at the head without waiting for space.
    The write that frees the host's room then executes, no request of
    either session is ever made, and every filler record matches the model.
    """
    if env.full:
        env.host.ring_log2 = 2
    rig = await setup(env)
    capacity = (1 << env.host.ring_log2) - 1 if env.full else FIFO_RECORDS
    filler = Filler(rig, 3, capacity)
    await filler.start()
    await filler.wait_answered()
    await wait_space(env, 0)
    env.log(f"filler gave {capacity} records, SPACE reads 0")

    # two sessions queued, the first at the head
    head, behind = 5, 6
    for session in (head, behind):
        refuse_requests(rig, session)
        await sessions.configure(env.host, session, sessions.Session(exchanges=2))
        assert await sessions.action(env.host, session, sessions.ACTION_START) == 0
    await env.clock.cycles(600)
    for session in (head, behind):
        state = await sessions.state(env.host, session)
        assert state["queued"] == 1, f"session {session} not queued: {state}"
    high = await req_valid_low(env, 200)
    assert high == 0, f"mac_req_valid high in {high} of 200 cycles with no result space"

    # abort behind the head, then at the head
    failures = []
    access = write_access(env, regs.WIN_ACTION + 4 * behind, sessions.ACTION_ABORT)
    took = await access.wait(RESPONSE_LIMIT)
    env.log(f"abort of session {behind}, behind the head: "
            f"{'answered after %d cycles' % took if took is not None else 'not answered'}")
    if took is None:
        failures.append(f"abort of session {behind} behind the head not answered")
    access = write_access(env, regs.WIN_ACTION + 4 * head, sessions.ACTION_ABORT)
    took = await access.wait(RESPONSE_LIMIT)
    env.log(f"abort of session {head} at the head: "
            f"{'answered after %d cycles' % took if took is not None else 'not answered'}")
    if took is None:
        failures.append(f"abort of session {head} at the queue head not answered within "
                        f"{RESPONSE_LIMIT} cycles")
    elif access.result != 0:
        failures.append(f"abort of session {head} answered {access.result}")

    # read the filler records, which frees their room
    free = Access(env, rig.collect())
    took = await free.wait(RESPONSE_LIMIT)
    if took is None:
        failures.append("the record reads and the RING_RD_INDEX write after the abort were not "
                        "answered")
    assert not failures, "; ".join(failures)

    # nothing of the aborted sessions, every filler record
    await rig.drain()
    rig.scoreboard.check()
    await env.clock.cycles(2000)
    for session in (head, behind):
        state = await sessions.state(env.host, session)
        assert state["state"] == "idle" and not state["queued"], \
            f"session {session} after the abort: {state}"
    assert not rig.errors, f"{len(rig.errors)} request errors, first: {rig.errors[0]}"
    rig.stop()
    await check_settled(env)


async def run_burst_peer(env, burst, exchanges, gap=10):
    """Frames of a burst, each offered a fixed gap after the previous one's local outcome"""
    previous = None
    for _ in range(exchanges):
        frame = await burst.frame(previous)
        if previous is not None:
            burst.expect_complete(previous)
        await burst.acknowledge(frame)
        await env.clock.cycles(gap)
        previous = frame
    await env.clock.cycles(200)
    await burst.report(previous)
    burst.expect_complete(previous)


async def wait_frame_held(env, cycles=1000, limit=200000):
    """Wait until a peer frame has waited at the RX port for a number of cycles"""
    held = 0
    for _ in range(limit):
        await env.clock.sample()
        if read(env.dut.mac_rx_valid) and not read(env.dut.mac_rx_ready):
            held += 1
            if held >= cycles:
                return
        else:
            held = 0
    raise AssertionError(f"no peer frame waited {cycles} cycles at the RX port")


async def abort_behind_held_frame(env, variant):
    """With the ring stopped, abort an unrelated idle session while a peer frame waits

    An initiator burst of 24 exchanges runs with refinement off, the peer
    sending each frame 10 cycles after the local outcome of the one before.
    Once the burst is live the ring is stopped, by clearing the enable or by
    a SLVERR on its first burst. Records then pile up until a peer frame
    waits at the RX port. 3,000 cycles later the abort of a configured,
    idle session and the write that lets the ring go on (the enable, or one
    to the error bit) must each be answered, and the burst must then
    complete with every record and the summary matching the model.
    """
    memory = RingMemory(env)
    memory.start()
    if variant == "slverr":
        memory.plan[0] = 2
    rig = await setup(env)
    config = rig.config
    config.refine = False
    rig.predict = predictor(config, rig.bw)
    await env.host.write32(regs.CTRL, regs.CTRL_INGEST | regs.CTRL_XCHG)
    idle = 40
    await sessions.configure(env.host, idle, sessions.Session(exchanges=2))
    burst = Burst(rig, 10, exchanges=24)
    await burst.start()
    if variant == "enable":
        await env.host.write32(regs.RING_CTRL, 0x30)
        env.log("ring enable cleared with the burst live")
    peer = cocotb.start_soon(run_burst_peer(env, burst, 24))

    # the ring takes no record, so a peer frame waits
    await wait_frame_held(env)
    if variant == "slverr":
        assert memory.error_cycles, "the first ring burst was not answered SLVERR"
    held = env.clock.now()
    env.log(f"peer frame waiting at the RX port in cycle {held}")
    await env.clock.cycles(3000)

    # abort an unrelated session, then let the ring take records
    failures = []
    abort = write_access(env, regs.WIN_ACTION + 4 * idle, sessions.ACTION_ABORT)
    took = await abort.wait(RESPONSE_LIMIT)
    env.log(f"abort of idle session {idle}: "
            f"{'answered after %d cycles' % took if took is not None else 'not answered'}")
    if took is None:
        failures.append(f"abort of idle session {idle} not answered within {RESPONSE_LIMIT} "
                        f"cycles")
    elif abort.result != 0:
        failures.append(f"abort of idle session {idle} answered {abort.result}")
    if variant == "enable":
        resume = write_access(env, regs.RING_CTRL, 0x31)
    else:
        if abort.done:
            await wait_status(env, STATUS_IDLE, STATUS_IDLE)
        resume = write_access(env, regs.RING_STATUS, STATUS_ERROR)
    took = await resume.wait(RESPONSE_LIMIT)
    env.log(f"ring resume write: "
            f"{'answered after %d cycles' % took if took is not None else 'not answered'}")
    if took is None:
        failures.append(f"the ring resume write not answered within {RESPONSE_LIMIT} cycles")
    elif resume.result != 0:
        failures.append(f"the ring resume write answered {resume.result}")
    assert not failures, "; ".join(failures)

    # the burst completes
    for _ in range(400):
        if peer.done():
            break
        await env.clock.cycles(500)
    assert peer.done(), "the peer's frames were not all taken"
    await burst.finish()
    assert not rig.errors, f"{len(rig.errors)} request errors, first: {rig.errors[0]}"
    rig.stop()
    await check_settled(env)


async def abort_behind_frame_enable(env):
    await abort_behind_held_frame(env, "enable")


async def abort_behind_frame_slverr(env):
    await abort_behind_held_frame(env, "slverr")


class HeldBurst(Burst):
    """An initiator burst whose request's TX-done waits for the test"""

    def __init__(self, rig, session, exchanges, hold=False):
        super().__init__(rig, session, exchanges)
        self.release = Event()
        if not hold:
            self.release.set()
        self.requested = Event()

    async def start(self, wait_live=True):
        await start_session(self.rig, self.session,
                            sessions.Session(exchanges=self.exchanges, role=1), self._request)
        if wait_live:
            await self.live.wait()
        else:
            await self.requested.wait()

    async def _request(self, request):
        env = self.env
        self.request_token = request.token
        tag = self.rig.tags.take()
        await env.phy.tx_event(tag, self.rig.bw, 0, self.rig.rng.randrange(2352))
        self.requested.set()
        await self.release.wait()
        await env.clock.cycles(40)
        await env.mac.txd.send(TxDone(self.session, request.token, tag, 0, 0))
        env.log(f"burst request {request.token} of session {self.session} acknowledged")
        self.live.set()


def expect_aborted(burst, frame, local):
    """An exchange ended by the abort, with its t2 and t3 if its local outcome came"""
    rig = burst.rig
    if local:
        fields = ex.initiator_record(burst.session, frame.token, frame.rx, frame.tx, None,
                                     burst_seq=1, status="XST_ABORTED")
        burst.ended.append((0, fields["t2"], fields["t3"], 0, frame.rx.cfo_hz, False,
                            frame.rx.causes))
        rig.scoreboard.expect(fields)
    else:
        fields = ex.failed_record(burst.session, frame.token, role=1, burst_seq=1,
                                  status="XST_ABORTED")
        burst.ended.append((0, 0, 0, 0, frame.rx.cfo_hz, False, 0))
        rig.scoreboard.expect(fields, compare=("rtype", "status", "session", "token", "role"))


async def aborted_burst(env, rig, session, point):
    """One initiator burst aborted at a named point; returns (RESERVED, SPACE) once settled"""
    exchanges = 3 if point == "two_after_local" else 4
    burst = HeldBurst(rig, session, exchanges, hold=point == "before_live")
    await burst.start(wait_live=point != "before_live")
    if point == "before_live":
        rig.scoreboard.expect(ex.failed_record(session, burst.request_token, role=1, burst_seq=1,
                                               status="XST_ABORTED"))
    elif point == "live_no_exchange":
        await env.clock.cycles(300)
    elif point == "one_before_local":
        first = await burst.frame()
        expect_aborted(burst, first, local=False)
    elif point == "one_after_local":
        first = await burst.frame()
        await burst.acknowledge(first)
        await env.clock.cycles(300)
        expect_aborted(burst, first, local=True)
    elif point == "delivered_then_local":
        first = await burst.frame()
        await burst.acknowledge(first)
        await env.clock.cycles(300)
        second = await burst.frame(first)
        burst.expect_complete(first)
        await burst.acknowledge(second)
        await env.clock.cycles(300)
        expect_aborted(burst, second, local=True)
    elif point == "two_after_local":
        first = await burst.frame()
        await burst.acknowledge(first)
        await env.clock.cycles(300)
        second = await burst.frame()
        await burst.acknowledge(second)
        await env.clock.cycles(300)
        expect_aborted(burst, first, local=True)
        expect_aborted(burst, second, local=True)
    await rig.collect()
    before = await env.host.read32(regs.RESERVED)
    assert await sessions.action(env.host, session, sessions.ACTION_ABORT) == 0, \
        f"abort of session {session} refused"
    env.log(f"session {session} aborted at {point}, RESERVED {before} just before")

    # every record of the burst, then the summary
    summaries = len(rig.summaries)
    wanted = summaries + (0 if point == "before_live" else 1)
    await rig.drain(summaries=wanted, limit=60000)
    await env.clock.cycles(2000)
    await rig.collect()
    rig.scoreboard.check()
    got = len(rig.summaries) - summaries
    env.log(f"{got} summaries after the abort at {point}")
    if point == "before_live":
        assert got <= 1, f"{got} summaries of a burst aborted before it was live"
    else:
        assert got == 1, f"{got} summaries"
    if got:
        summary = rig.summaries[-1][1]
        assert summary["session"] == session, f"summary of session {summary['session']}"
        assert summary["status"] == SST_ABORTED, f"summary status {summary['status']}"
        if point not in ("before_live", "one_before_local"):
            check_summary(env, burst, summary, rig.config, session, aborted=True)
    reserved = await env.host.read32(regs.RESERVED)
    space = await env.host.read32(regs.SPACE)
    state = await sessions.state(env.host, session)
    assert state["state"] == "idle", f"session {session} after the abort: {state}"
    env.log(f"after the abort at {point}: RESERVED {reserved}, SPACE {space}")
    return reserved, space


# Abort points: three bursts at the point that leaks, then the others
ABORT_POINTS = ("delivered_then_local",) * 3 + ("before_live", "live_no_exchange",
                                                "one_before_local", "one_after_local",
                                                "two_after_local")


async def abort_gives_back_space(env):
    """Result space after initiator bursts aborted at every point (AP-full)

    Ring of 16 slots, so SPACE reads 15 with nothing reserved. After every
    record of an aborted burst is accepted and confirmed, RESERVED must read
    0 and SPACE 15 again. The records match the model, the exchanges cut
    short by the abort as XST_ABORTED and the summary as SST_ABORTED.
    """
    env.host.ring_log2 = 4
    rig = await setup(env)
    capacity = (1 << env.host.ring_log2) - 1
    failures = []
    for index, point in enumerate(ABORT_POINTS):
        reserved, space = await aborted_burst(env, rig, 20 + index, point)
        if reserved != 0 or space != capacity:
            failures.append(f"burst {index + 1} aborted at {point}: RESERVED {reserved}, "
                            f"SPACE {space} of {capacity}")
    for text in failures:
        env.log(text)
    assert not rig.errors, f"{len(rig.errors)} request errors, first: {rig.errors[0]}"
    assert not failures, f"{len(failures)} of {len(ABORT_POINTS)} bursts left space " \
        f"reserved, first: {failures[0]}"
    rig.stop()
    await check_settled(env)


# Valid and ready outputs that must be low while rst_n is low
RESET_LOW = ("mac_req_valid", "mac_txd_ready", "mac_rx_ready", "s_axil_awready",
             "s_axil_wready", "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid",
             "m_axi_awvalid", "m_axi_wvalid", "irq")


def high_outputs(env):
    return [name for name in RESET_LOW if has(env.dut, name) and read(getattr(env.dut, name))]


async def wait_high(env, name, limit=20000):
    for _ in range(limit):
        await env.clock.sample()
        if read(getattr(env.dut, name)):
            return
    raise AssertionError(f"{name} did not rise within {limit} cycles")


async def hold_outputs(env, rig, ring_channel):
    """A write and a read whose responses wait, a send request and a ring burst waiting"""
    master = env.host.axil
    ram = env.host.ram
    if ring_channel is not None:
        getattr(ram, ring_channel).pause = True
    filler = Filler(rig, 3, 1)
    await filler.start()
    await filler.wait_answered()
    if ring_channel is not None:
        await wait_high(env, "m_axi_awvalid" if ring_channel == "aw_channel" else "m_axi_wvalid")
    env.mac.requests.pacer.probability = 0.0
    refuse_requests(rig, 4)
    await sessions.configure(env.host, 4, sessions.Session(exchanges=1))
    assert await sessions.action(env.host, 4, sessions.ACTION_START) == 0
    await wait_high(env, "mac_req_valid")
    master.write_if.b_channel.pause = True
    master.read_if.r_channel.pause = True
    pending = [write_access(env, regs.IRQ_ENABLE, regs.IRQ_RECORDS),
               read_access(env, regs.ID)]
    await wait_high(env, "s_axil_bvalid")
    await wait_high(env, "s_axil_rvalid")
    await env.clock.cycles(5)
    return pending


async def reset_with_outputs_held(env, cycles=6):
    """Drop rst_n inside a cycle and check the outputs before and at every edge of the reset"""
    await RisingEdge(env.dut.clk)
    await Timer(1, unit="ns")
    before = high_outputs(env)
    env.dut.rst_n.value = 0
    env.clock.in_reset = True
    await Timer(200, unit="ps")
    await ReadOnly()
    failures = []
    seen = high_outputs(env)
    env.log(f"high before rst_n fell: {before}, after it fell: {seen}")
    if seen:
        failures.append(f"{', '.join(seen)} high after rst_n fell, before the first reset edge")
    for cycle in range(cycles):
        await RisingEdge(env.dut.clk)
        await Timer(100, unit="ps")
        await ReadOnly()
        seen = high_outputs(env)
        if seen:
            failures.append(f"{', '.join(seen)} high in cycle {cycle} of the reset")
    await RisingEdge(env.dut.clk)
    return failures


async def release_reset_with_access(env):
    """Release reset and make a write and a read from the first cycle after it"""
    master = env.host.axil
    master.write_if.b_channel.pause = False
    master.read_if.r_channel.pause = False
    env.mac.requests.pacer.probability = 1.0
    if env.host.ram is not None:
        env.host.ram.aw_channel.pause = False
        env.host.ram.w_channel.pause = False
    env.mac.txd.flush()
    env.mac.rx.flush()
    env.phy.flush()
    env.host.read_index = 0
    env.dut.rst_n.value = 1
    env.clock.in_reset = False
    env.clock.reset_cycle = env.clock.now()
    if env.clock.on_reset:
        env.clock.on_reset(env.clock.reset_cycle + 1)
    write = write_access(env, regs.COAL_COUNT, 0x5)
    read_id = read_access(env, regs.ID)
    await RisingEdge(env.dut.clk)
    await ReadOnly()
    readies = {name: read(getattr(env.dut, f"s_axil_{name}"))
               for name in ("awready", "wready", "arready")}
    assert all(readies.values()), f"AXI4-Lite readies in the first cycle after reset: {readies}"
    assert await write.wait(200) is not None, "write after reset not answered"
    assert await read_id.wait(200) is not None, "read after reset not answered"
    assert write.result == 0, f"write after reset answered {write.result}"
    assert read_id.result == (regs.ID_VALUE, 0), f"ID after reset reads {read_id.result}"
    value = await env.host.read32(regs.COAL_COUNT)
    assert value == 0x5, f"COAL_COUNT reads {value:#x} after the write in the first cycle"


async def outputs_low_in_reset(env):
    """Every valid and ready output is low in every cycle in which rst_n is low

    Responses of a write and a read wait with BREADY and RREADY low, a send
    request waits with mac_req_ready low, and in AP-full a ring burst waits
    with AWREADY low (then, in a second round, with WREADY low). rst_n then
    falls inside a cycle, and the outputs are sampled before the next edge
    and at every edge of the reset. A write and a read are made from the
    first cycle after reset ends.
    """
    rounds = ("aw_channel", "w_channel") if env.full else (None,)
    failures = []
    for channel in rounds:
        rig = await setup(env)
        await hold_outputs(env, rig, channel)
        rig.stop()
        env.log(f"outputs held{' with the ring ' + channel + ' paused' if channel else ''}: "
                f"{high_outputs(env)}")
        found = await reset_with_outputs_held(env)
        failures.extend(f"{channel or 'no ring'}: {text}" for text in found)
        await release_reset_with_access(env)
    for text in failures:
        env.log(text)
    assert not failures, f"{len(failures)} reset cycles with outputs high, first: {failures[0]}"


class GapMemory(RingMemory):
    """Ring memory that waits a set number of cycles before chosen responses"""

    def __init__(self, env):
        super().__init__(env)
        self.gap = {}  # burst number -> cycles to wait once responses are released

    async def _send(self, b):
        index = len(self.responses)
        await self.release.wait()
        if index in self.gap:
            await self.env.clock.cycles(self.gap[index])
        await super()._send(b)


# (bursts answered OKAY before the SLVERR, cycles between the last OKAY and the SLVERR)
ERROR_TRIALS = tuple((okay, gap) for okay in (0, 1, 2, 3) for gap in (0, 2, 4, 5, 6, 7, 8, 10))
TRIAL_RECORDS = 8


async def ring_error_stops_writer(env):
    """After an error response the ring writer starts no burst until the error is cleared

    Each trial holds the ring's write responses while a filler session of
    eight failed exchanges puts four bursts in flight and leaves records
    waiting behind them. The responses are then released, zero to three
    answered OKAY and the next SLVERR, with a swept gap before the SLVERR.
    From the cycle of the error response on, m_axi_awvalid must stay low
    until the error bit is cleared, RING_WR_INDEX must stay at the failed
    slot, the writer must then start again from it, and every record must
    match the model with nothing left reserved.
    """
    memory = GapMemory(env)
    memory.start()

    # the memory takes every address and beat while its responses are held, so AWREADY stays high
    env.host.ram.aw_channel.queue_occupancy_limit = 16
    env.host.ram.w_channel.queue_occupancy_limit = 32
    rig = await setup(env)
    highs = []
    watching = [False]

    async def watch():
        while True:
            await env.clock.sample()
            if watching[0] and read(env.dut.m_axi_awvalid):
                highs.append(env.clock.now())

    watcher = cocotb.start_soon(watch())
    failures = []
    for trial, (okay, gap) in enumerate(ERROR_TRIALS):
        memory.release.clear()
        first = len(memory.addresses)
        memory.plan[first + okay] = 2
        memory.gap[first + okay] = gap
        filler = Filler(rig, 40 + trial, TRIAL_RECORDS)
        await filler.start()
        for _ in range(400):
            if memory.aw_fires - memory.b_fires >= 4:
                break
            await env.clock.cycles(20)
        await filler.wait_answered()
        in_flight = memory.aw_fires - memory.b_fires
        assert in_flight == 4, f"{in_flight} bursts in flight, four expected"

        # release the responses, the error after the OKAYs
        highs.clear()
        begin = env.clock.now()
        watching[0] = True
        memory.release.set()
        status = await wait_status(env, STATUS_IDLE | STATUS_ERROR, STATUS_IDLE | STATUS_ERROR)
        await env.clock.cycles(100)
        watching[0] = False
        failed = memory.slot(memory.addresses[first + okay])
        index = await env.host.read32(regs.RING_WR_INDEX)
        text = f"{okay} OKAY, then SLVERR after {gap} cycles"
        error = [cycle for cycle in memory.error_cycles if cycle >= begin][0]
        late = [cycle for cycle in highs if cycle > error]
        if late:
            failures.append(f"{text}: m_axi_awvalid high in cycle {late[0]}, error response "
                            f"in cycle {error}")
        if index != failed:
            failures.append(f"{text}: RING_WR_INDEX {index} with the failed slot {failed}")

        # clear the error; the writer goes on from the failed record
        restart = len(memory.addresses)
        assert await env.host.write(regs.RING_STATUS, STATUS_ERROR) == 0, \
            f"clearing the error refused, RING_STATUS {status:#x}"
        for _ in range(200):
            if len(memory.addresses) > restart:
                break
            await env.clock.cycles(10)
        assert len(memory.addresses) > restart, "the writer did not start again"
        resumed = memory.slot(memory.addresses[restart])
        if resumed != failed:
            failures.append(f"{text}: the writer restarted at slot {resumed}, not {failed}")
        await rig.drain(limit=40000)
        rig.scoreboard.check()
        starts = [cycle - error for cycle in memory.aw_starts if cycle >= begin]
        env.log(f"{text}: {'a burst started' if late else 'no burst started'} before the error "
                f"was cleared, bursts started at {starts[:8]} cycles from the error response")
    watcher.cancel()
    for text in failures:
        env.log(text)
    assert not rig.errors, f"{len(rig.errors)} request errors, first: {rig.errors[0]}"
    rig.stop()
    assert not failures, f"{len(failures)} failures in {len(ERROR_TRIALS)} trials, " \
        f"first: {failures[0]}"
    await check_settled(env)


async def tx_traffic(env, index, stop, run=12, pause=10):
    """Runs of TX events every two cycles, every one on the same frame-table entry

    A calibration write waits while a run lasts, because the PHY's words
    take the register file's write port in every cycle of it, so the runs
    are kept short.
    """
    tags = itertools.cycle(range(index, 256, 16))
    while not stop.is_set():
        for _ in range(run):
            await env.phy.tx_event(next(tags), 0, 0, 0)
        await env.clock.cycles(pause)


async def read_then_write(env, address, old, new, delay):
    """A read, then 1 to 4 cycles later a write of the same register; returns the failures"""
    failures = []
    first = write_access(env, address, old)
    if await first.wait(2000) is None:
        return [f"{address:#06x}: write of {old:#x} not answered"]
    await env.clock.edge()
    read_old = read_access(env, address)
    await env.clock.cycles(delay)
    write_new = write_access(env, address, new)
    if await read_old.wait(2000) is None or await write_new.wait(2000) is None:
        return [f"{address:#06x}: access after {delay} cycles not answered"]
    value, resp = read_old.result
    if resp != 0 or value != old:
        failures.append(f"{address:#06x}: read with the write {delay} cycles later gave "
                        f"{value:#x} (resp {resp}), expected {old:#x}")
    if write_new.result != 0:
        failures.append(f"{address:#06x}: write answered {write_new.result}")
    again = read_access(env, address)
    if await again.wait(2000) is None:
        return failures + [f"{address:#06x}: read after the write not answered"]
    value = again.result[0]
    if value != new:
        failures.append(f"{address:#06x}: reads {value:#x} after the write of {new:#x}")
    return failures


CAL_FIELDS = ("write", "index", "wdata", "wstrb")


def cal_port(env):
    """The time base's calibration port, as the specification names it"""
    core = env.dut.dut.u_core
    if has(core, "u_timebase") and has(core.u_timebase, "cal_port"):
        return core.u_timebase.cal_port
    # the core's interface instance bound to the time base's cal_port
    fields = CAL_FIELDS + ("req", "ack")
    if has(core, "cal_win") and all(has(core.cal_win, name) for name in fields):
        return core.cal_win
    names = sorted(child._name for child in core)
    raise AssertionError(f"no time base with a cal_port under the core: {names}")


class CalHoldWatch:
    """Checks that the host holds the calibration request until ack"""

    def __init__(self, env):
        self.env = env
        self.port = cal_port(env)
        self.errors = []
        self.task = cocotb.start_soon(self._loop())

    async def _loop(self):
        held = None
        while True:
            await self.env.clock.sample()
            port = self.port
            if not read(port.req):
                held = None
                continue
            values = {name: read(getattr(port, name)) for name in CAL_FIELDS}
            if held is not None and values != held:
                self.errors.append(f"cycle {self.env.clock.now()}: request changed from {held} "
                                   f"to {values} before ack")
            held = None if read(port.ack) else values


async def calibration_read_then_write(env):
    """Reads of the calibration tables and windows with a write 1 to 4 cycles behind

    TX events every two cycles on one frame-table entry keep the time base's
    register file busy. Each register is read, and 1 to 4 cycles later
    written. The read must return the value before the write, and the write
    must take effect.
    """
    rig = await setup(env)
    await sessions.configure(env.host, 9, sessions.Session(exchanges=2))
    watch = CalHoldWatch(env)
    stop = Event()
    traffic = cocotb.start_soon(tx_traffic(env, 5, stop))
    await env.clock.cycles(20)
    targets = [
        (regs.TX_CAL + 4 * 5, 0x1234, 0xBEEF),
        (regs.TX_CAL + 4 * 0, 0x00A5, 0x5A00),
        (regs.RX_CAL + 4 * 5, 0x2345, 0xCAFE),
        (regs.RX_CAL + 4 * 15, 0x0F0F, 0xF0F0),
        (regs.WIN_TONE_MAP + 4 * 100, 0x55555555, 0xAAAAAAAA),
        (sessions.address(9, 0), 0x1234_0010, 0x2345_0020),
    ]
    failures = []
    for address, old, new in targets:
        for delay in range(1, 5):
            found = await read_then_write(env, address, old, new, delay)
            failures.extend(found)
            env.log(f"{address:#06x} read, write {delay} cycles later: "
                    f"{'ok' if not found else found[0]}")
    stop.set()
    await traffic
    watch.task.cancel()
    rig.stop()
    for text in watch.errors[:4]:
        env.log(f"calibration port: {text}")
    assert not failures, f"{len(failures)} read and write pairs went wrong, first: {failures[0]}"
    assert not watch.errors, f"calibration request not held until ack {len(watch.errors)} " \
        f"times, first: {watch.errors[0]}"
