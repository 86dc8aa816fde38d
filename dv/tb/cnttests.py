"""Counter file checks at the top"""

import cocotb
from cocotb.triggers import Event, ReadOnly, RisingEdge

from swrmodel import channels
from swrmodel import exchange as ex
from swrmodel import integrity as integ
from swrmodel import timebase as tbm
from swrmodel.ingest import ToneMap

from . import regs, sessions
from .config import BlockConfig, program, standard_map
from .exchtests import check_settled, check_summary, run_initiator, run_responders
from .integtests import FLOOR_PS, FLOOR_RTTS, LEAD, PREPATH, SPREAD, run_case
from .mac import RxEvent, TxDone
from .meastests import OVERFLOW_BINS, wait_counter
from .peer import wait_measurements
from .ringtests import ring_error
from .signals import read

COUNTER_SLOTS = 36
NAMES = {index: name for name, index in regs.COUNTER.items()}
MATCH_LIMIT = 65535
WRAP = 1 << 32

# A read that executes this many cycles or more after an event includes it
INCLUDE_CYCLES = 48

# After reset: reads answer zero until this cycle, and every event is in from the next
SWEEP_CYCLES = 32
FIRST_PASS_WRITTEN = 78

# RVALID of a counter read, and of any other register read, after the cycle it executes
COUNTER_READ_RVALID = 2
REGISTER_READ_RVALID = 1

# Cycles from a MAC transfer to the latest cycle its discard can count in, to be safe:
# stage 0 waits for stage 2 to empty, then three stages and the registered pulse
MAC_EVENT_MARGIN = 16

# Cycles a check waits past the last event it knows of
SETTLE = INCLUDE_CYCLES + MAC_EVENT_MARGIN

# Frame-table entries
FTAB_ENTRIES = 16


def counter_address(index):
    return regs.COUNTERS + 4 * index


def label(index):
    return NAMES.get(index, f"index {index}")


async def read_all(env):
    return [await env.host.read32(counter_address(index)) for index in range(COUNTER_SLOTS)]


class Ledger:
    """Value every counter must read, from the test's own stimulus"""

    def __init__(self, env):
        self.env = env
        self.counts = [0] * COUNTER_SLOTS

    def add(self, **steps):
        for name, count in steps.items():
            index = regs.COUNTER[name]
            if name.startswith("MATCH_"):
                self.counts[index] = min(self.counts[index] + count, MATCH_LIMIT)
            else:
                self.counts[index] = (self.counts[index] + count) % WRAP

    def value(self, name):
        return self.counts[regs.COUNTER[name]]

    def set(self, name, value):
        self.counts[regs.COUNTER[name]] = value

    def add_records(self, words):
        """Host counters of delivered records, and the measurements behind them"""
        for word in words:
            record = ex.decode(word)
            if isinstance(record, dict):
                self.add(HOST_SUMMARIES=1, AVG_BURSTS=1, HOST_DELIVERED=1)
                continue
            self.add(HOST_EXCHANGES=1, HOST_DELIVERED=1)
            for bit, name in enumerate(regs.INTEG_COUNTERS):
                if record.integrity >> bit & 1:
                    self.add(**{name: 1})
            if record.toa_valid:
                self.add(MEAS_DONE=1)
            elif record.status_name == "XST_INVALID":
                self.add(MEAS_INVALID=1)

    async def check(self, text, settle=SETTLE):
        """Wait past the inclusion bound, then read every index against the ledger"""
        await self.env.clock.cycles(settle)
        seen = await read_all(self.env)
        wrong = {label(index): (seen[index], self.counts[index])
                 for index in range(COUNTER_SLOTS) if seen[index] != self.counts[index]}
        assert not wrong, f"{text}: counters (seen, expected) {wrong}"
        shown = {label(index): value for index, value in enumerate(seen) if value}
        self.env.log(f"{text}: all {COUNTER_SLOTS} indices as expected, nonzero {shown}")


class FrameTable:
    """Which entries hold a live frame, to tell what an allocation counts"""

    def __init__(self):
        self.live = {}
        self.claimed = set()

    def allocate(self, tag):
        index = tag % FTAB_ENTRIES
        counted = None
        if index in self.live:
            counted = "FTAB_CLAIM_LOST" if index in self.claimed else "FTAB_EVICT"
        self.live[index] = tag
        self.claimed.discard(index)
        return counted

    def claim(self, tag):
        self.claimed.add(tag % FTAB_ENTRIES)

    def release(self, tag):
        index = tag % FTAB_ENTRIES
        if self.live.get(index) == tag:
            del self.live[index]
            self.claimed.discard(index)


class ReadTiming:
    """Cycle in which each AXI4-Lite read executes, seen at the ports

    On an idle bus a read executes in the cycle after its AR transfer, so a
    read can be placed in a chosen cycle once the master's own delay from the
    call to AR is known.
    """

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.ar_cycles = []
        self.rvalid_rises = []
        self.delay = None
        cocotb.start_soon(self._monitor())

    async def _monitor(self):
        dut = self.dut
        previous = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = self.env.clock.now()
            if read(dut.s_axil_arvalid) and read(dut.s_axil_arready):
                self.ar_cycles.append(cycle)
            rvalid = read(dut.s_axil_rvalid)
            if rvalid and not previous:
                self.rvalid_rises.append(cycle)
            previous = rvalid and not read(dut.s_axil_rready)

    async def read(self, address):
        """Value, cycle it executed, and cycles from there to RVALID"""
        count = len(self.ar_cycles)
        value = await self.env.host.read32(address)
        assert len(self.ar_cycles) == count + 1, "another read shared the bus"
        executed = self.ar_cycles[-1] + 1
        return value, executed, self.rvalid_rises[-1] - executed

    async def calibrate(self):
        delays = set()
        for _ in range(4):
            await RisingEdge(self.dut.clk)
            called = self.env.clock.now()
            _, executed, _ = await self.read(regs.ID)
            delays.add(executed - called)
        assert len(delays) == 1, f"read delays from the call vary: {delays}"
        self.delay = delays.pop()
        self.env.log(f"a read called in cycle n executes in cycle n+{self.delay}")

    async def read_at(self, address, cycle):
        """Read that executes exactly in a given cycle"""
        start = cycle - self.delay
        assert self.env.clock.now() < start, f"too late to read in cycle {cycle}"
        while self.env.clock.now() < start:
            await RisingEdge(self.dut.clk)
        value, executed, _ = await self.read(address)
        assert executed == cycle, f"read meant for cycle {cycle} executed in {executed}"
        return value


async def cfo_run(env, tag, first, count):
    """Orphan CFO values presented back to back from a given cycle; returns their cycles"""
    dut = env.dut
    while env.clock.now() < first:
        await RisingEdge(dut.clk)
    assert env.clock.now() == first, f"CFO run meant for cycle {first} starts late"
    for step in range(count):
        dut.phy_cfo_valid.value = 1
        dut.phy_cfo_tag.value = tag
        dut.phy_cfo_hz.value = (step * 977) & 0xFFFFFF
        await RisingEdge(dut.clk)
    dut.phy_cfo_valid.value = 0
    return list(range(first, first + count))


def measurement_config():
    """Map 0 for 64 points, map 1 for the backlog overflow"""
    config = BlockConfig(tick=2000, xchg_timeout=20000)
    config.detector.window = 64
    config.detector.tail_start = 32
    config.detector.tail_log2len = 4
    config.detector.precursor = 16
    config.add_map(0, standard_map(6))
    config.add_map(1, ToneMap.from_bins(10, take=OVERFLOW_BINS))
    return config


def good_channel(seed=1):
    return channels.single_path(4.25, n_fft=64, bw_mhz=20, chains=2, seed=seed,
                                bins=channels.default_tones(64))


class Stimulus:
    """Port stimulus that steps counters, with the ledger kept alongside"""

    def __init__(self, env):
        self.env = env
        self.ledger = Ledger(env)
        self.frames = FrameTable()
        self.config = None

    async def setup(self):
        self.config = measurement_config()
        await self.env.host.wait_sweep()
        await program(self.env.host, self.config)

    async def timing_event(self, tag, kind=0, bw=0, tone_map=0, chains=2):
        counted = self.frames.allocate(tag)
        if counted:
            self.ledger.add(**{counted: 1})
        if kind:
            return await self.env.phy.tx_event(tag, bw)
        return await self.env.phy.rx_event(tag, bw, tone_map, chains)

    async def measure(self, tag, channel, bw=0, tone_map=0, chains=None, beats_of=None):
        await self.timing_event(tag, bw=bw, tone_map=tone_map,
                                chains=channel.chains if chains is None else chains)
        await self.env.clock.cycles(4)
        await self.env.phy.measurement(tag, channel, chains=beats_of)

    async def settle_on(self, name, text, settle=SETTLE):
        await wait_counter(self.env, name, self.ledger.value(name))
        await self.ledger.check(text, settle)

    async def drops(self):
        """Each drop cause, and a valid and an invalid result"""
        env = self.env
        good = good_channel()

        await env.phy.measurement(0x20, good)
        self.ledger.add(DROP_NOEVT=1)
        await self.settle_on("DROP_NOEVT", "tones with no RX event")

        await self.measure(0x01, good, tone_map=5)
        self.ledger.add(DROP_MAP=1)
        await self.settle_on("DROP_MAP", "a map that is not valid")

        # more chains than the build has; AP-full takes every size the fields can name
        if not env.full:
            await self.measure(0x02, good, chains=4, beats_of=[0])
            self.ledger.add(DROP_SIZE=1)
            await self.settle_on("DROP_SIZE", "four chains in AP-lite")

        await self.measure(0x03, good, beats_of=[1])
        self.ledger.add(DROP_COUNT=1)
        await self.settle_on("DROP_COUNT", "a first beat of chain 1")

        await self.timing_event(0x04)
        await self.timing_event(0x05)
        await env.clock.cycles(4)
        await env.phy.measurement(0x04, good, chains=[0])
        await env.phy.measurement(0x05, good)
        self.ledger.add(DROP_INCMP=1, DROP_BUSY=1)
        await wait_counter(env, "DROP_INCMP", self.ledger.value("DROP_INCMP"))
        await self.settle_on("DROP_BUSY", "a measurement cut short by the next tag")

        overflow = channels.single_path(3.0, n_fft=1024, bw_mhz=80, chains=2, seed=5,
                                        bins=list(OVERFLOW_BINS))
        await self.measure(0x06, overflow, bw=2, tone_map=1)
        self.ledger.add(DROP_OVFL=1)
        await self.settle_on("DROP_OVFL", "a full backlog", settle=5000)

        await self.measure(0x07, good)
        self.ledger.add(MEAS_DONE=1)
        await self.settle_on("MEAS_DONE", "a valid result")

        await self.measure(0x08, channels.noise_only(n_fft=64, bw_mhz=20, chains=2, seed=3))
        self.ledger.add(MEAS_INVALID=1)
        await self.settle_on("MEAS_INVALID", "an invalid result")

    async def frame_table(self):
        """Orphan CFO, eviction, and a result whose entry was taken by a newer frame"""
        env = self.env

        # a CFO for a live RX entry counts nothing, one for no entry is an orphan
        await env.phy.cfo(0x07, 1200)
        await env.phy.cfo(0x19, 1200)
        self.ledger.add(FTAB_ORPHAN=1)
        await self.settle_on("FTAB_ORPHAN", "a CFO value with no entry")

        await self.timing_event(0x11, kind=1)
        await self.settle_on("FTAB_EVICT", "a TX event on a live unclaimed entry")

        # the newer frame arrives while the result is still being formed
        await self.measure(0x0A, good_channel())
        await self.timing_event(0x1A, kind=1)
        self.ledger.add(FTAB_ORPHAN=1, MEAS_DONE=1)
        await wait_counter(env, "MEAS_DONE", self.ledger.value("MEAS_DONE"))
        await self.settle_on("FTAB_ORPHAN", "a result whose entry was reallocated")

    async def next_request(self, session):
        env = self.env
        for _ in range(100):
            if not env.mac.requests.queue.empty():
                request = env.mac.requests.queue.get_nowait()
                assert request.session == session, f"request of session {request.session}"
                return request
            await env.clock.cycles(200)
        raise AssertionError(f"no request of session {session}")

    async def collect_records(self, count, limit=100):
        """Wait for records, adding them to the ledger"""
        found = []
        for _ in range(limit):
            await self.env.clock.cycles(1000)
            words = await self.env.host.collect()
            self.ledger.add_records(words)
            found.extend(ex.decode(word) for word in words)
            if len(found) >= count:
                return found
        raise AssertionError(f"{len(found)} of {count} records")

    async def claim_lost(self, session=3):
        """A responder exchange whose RX entry is reallocated while claimed, then times out"""
        env = self.env
        host = env.host
        await host.start_ring()
        await sessions.responder(host, session, exchanges=1)
        await host.write32(regs.CTRL, regs.CTRL_INGEST | regs.CTRL_REFINE | regs.CTRL_XCHG)
        token = (await self.next_request(session)).token

        # our frame leaves and is acknowledged, which joins and frees its entry
        tx_tag, rx_tag = 0x0B, 0x0C
        phase = 700
        counted = self.frames.allocate(tx_tag)
        if counted:
            self.ledger.add(**{counted: 1})
        tx_event = await env.phy.tx_event(tx_tag, 0, 0, phase)
        stamp, epoch = env.stamp(tx_event.cycle)
        tx = ex.Stamp("MEAS_TX", tbm.tod(stamp, phase, self.config.tx_cal[0]), epoch)
        await env.mac.txd.send(TxDone(session, token, tx_tag, 0, 0))
        self.frames.release(tx_tag)

        # the response's entry is claimed, then taken by a newer frame before any tone
        await self.timing_event(rx_tag)
        await env.mac.rx.send(RxEvent(session, token, rx_tag, 0))
        self.frames.claim(rx_tag)
        await env.clock.cycles(100)
        await self.timing_event(rx_tag + FTAB_ENTRIES, kind=1)
        await self.settle_on("FTAB_CLAIM_LOST", "a claimed entry reallocated")

        # the slot ends by its timeout with t1 only
        scoreboard = ex.Scoreboard(env.log)
        fields = ex.timeout_record(session, token, tx)
        compare = [name for name in fields if name != "burst_seq"]
        scoreboard.expect(fields, compare)
        for record in await self.collect_records(1):
            scoreboard.observe(record.word)
        scoreboard.check()
        await self.settle_on("HOST_DELIVERED", "the timeout record of the lost claim")
        return token

    async def matcher_discards(self, session, token):
        """Late, stale, early, burstless and malformed MAC events"""
        env = self.env
        kinds = {"duplicate": "MATCH_DUP", "stale": "MATCH_STALE",
                 "out_of_order": "MATCH_OOO"}

        # the ended exchange's own token, then tokens of a session never opened
        assert env.mac.requests.queue.empty(), f"session {session} asked for another exchange"
        await env.mac.txd.send(TxDone(session, token, 0x3E, 0, 0))
        self.ledger.add(**{kinds[ex.classify(token, token)]: 1})
        fresh = 40
        for value in (0, 200, 3):
            await env.mac.txd.send(TxDone(fresh, value, 0x3E, 0, 0))
            await env.mac.rx.send(RxEvent(fresh, value, 0x3E, 0))
            self.ledger.add(**{kinds[ex.classify(value, 0)]: 2})
        await env.clock.cycles(MAC_EVENT_MARGIN)
        await self.ledger.check("TX-done and response events of no open exchange")

        await env.mac.rx.send(RxEvent(41, 5, 0x3E, 1))
        self.ledger.add(MATCH_NO_BURST=1)
        await env.clock.cycles(MAC_EVENT_MARGIN)
        await self.ledger.check("a peer frame with no burst")

        # an acknowledgment of a peer frame in a build without the initiator role
        if not env.full:
            await env.mac.txd.send(TxDone(42, 0, 0x3E, 1, 3))
            self.ledger.add(MATCH_PROTOCOL=1)
            await env.clock.cycles(MAC_EVENT_MARGIN)
            await self.ledger.check("a TX-done of kind 1 in AP-lite")

    async def refused_status(self, session=5):
        """AP-full: the TX-done of our own frame with status 3, which only kind 1 may carry

        The event names the open exchange, so no token classification applies.
        The specification leaves the exchange's own end open, so its record is
        only counted.
        """
        env = self.env
        await sessions.responder(env.host, session, exchanges=1, retry_limit=0)
        request = await self.next_request(session)
        await self.timing_event(0x0D, kind=1)
        await env.mac.txd.send(TxDone(session, request.token, 0x0D, 0, 3))
        self.ledger.add(MATCH_PROTOCOL=1)
        await env.clock.cycles(MAC_EVENT_MARGIN)
        await self.ledger.check("a TX-done of kind 0 with status 3")
        records = await self.collect_records(1)
        env.log(f"the exchange ended {records[0].status_name}")
        await self.settle_on("HOST_DELIVERED", "the record of that exchange")

    async def lost_marks(self, count=16):
        """One-beat measurements with a new tag every cycle fill the mark queue"""
        env = self.env
        tags = [0x40 + offset for offset in range(count)]
        for tag in tags:
            await self.timing_event(tag)
        await env.clock.cycles(4)

        # every one-beat measurement is dropped once: abandoned by the next tag (or the
        # gap) once admitted, or dropped busy while the path still holds the one before
        before = {name: self.ledger.value(name) for name in ("DROP_INCMP", "DROP_BUSY")}
        beats = [(1000, -500, 0, tag, False, False) for tag in tags]
        done = Event()
        await env.phy.tone_queue.put((beats, done))
        await done.wait()
        await env.clock.cycles(self.config.gap_limit + SETTLE)
        seen = {name: await env.host.counter(name) - value for name, value in before.items()}
        lost = await env.host.counter("INGEST_MARK_LOST")
        marks = count + seen["DROP_INCMP"]
        env.log(f"{count} one-beat measurements: {seen}, {lost} of {marks} status marks lost")
        assert sum(seen.values()) == count and min(seen.values()) >= 1, \
            f"drops {seen} after {count} one-beat measurements"
        assert 1 <= lost <= marks, f"INGEST_MARK_LOST reads {lost} of {marks} marks"
        self.ledger.add(**seen)
        self.ledger.set("INGEST_MARK_LOST", lost)
        await self.ledger.check("a run of one-beat measurements")


async def counter_events(env):
    """Every counter stepped by its own event at the ports, all others unchanged"""
    stimulus = Stimulus(env)
    await stimulus.setup()
    await stimulus.ledger.check("after reset and set-up")
    await stimulus.drops()
    await stimulus.frame_table()
    token = await stimulus.claim_lost(session=3)
    await stimulus.matcher_discards(3, token)
    await stimulus.lost_marks()
    if env.full:
        await stimulus.refused_status()
    if not env.full:
        env.log("AP-lite: AVG_BURSTS, AVG_ORPHANS and INTEG_RTT_FLOOR read zero throughout")


def late_follow_ups(words, session):
    """Follow-ups that the initiator peer sends for exchanges already ended at their joins

    Each names the session's last ended token, so the matcher discards it as a
    duplicate.
    """
    records = [ex.decode(word) for word in words]
    return sum(1 for record in records if isinstance(record, ex.Record) and record.role == 1
               and record.session == session and record.status_name != "XST_COMPLETE")


async def drain(env, limit=40):
    """Collect every record left, with the ring or FIFO empty at the end"""
    for _ in range(limit):
        await env.host.collect()
        if not await env.host.read32(regs.RES_STATUS) & 0xFFFF:
            return
        await env.clock.cycles(500)
    raise AssertionError("records still held by the host interface")


async def counter_results(env):
    """Record, summary, ring error and stray response counters against the records"""
    ledger = Ledger(env)
    if env.full:
        # three sessions of three exchanges with one ring write answered SLVERR
        await ring_error(env, 2, 0)
        env.peer.stop()
        ledger.add(HOST_RING_ERR=1)

        # a stray response once nothing is in flight
        channel = env.host.ram.b_channel
        response = channel._transaction_obj()
        response.bid = 0
        response.bresp = 0
        await type(channel).send(channel, response)
        ledger.add(HOST_STRAY=1)
        await env.clock.cycles(20)

        # an initiator burst with its summary
        peer, summary, config = await run_initiator(env, 10, exchanges=3, first_tag=100)
        peer.stop()
        check_summary(env, peer, summary, config, 10)
    else:
        peer, _ = await run_responders(env, [1, 2], exchanges=2)
        peer.stop()
    await drain(env)
    ledger.add_records(env.host.records)
    if env.full:
        ledger.add(MATCH_DUP=late_follow_ups(env.host.records, 10))
    await ledger.check(f"{len(env.host.records)} records delivered")


async def integrity_counters(env):
    """Counters 32 to 35 after one flagged record of each cause"""
    for case, session, first_tag in ((LEAD, 20, 1), (SPREAD, 21, 20), (PREPATH, 22, 40)):
        await run_case(env, case, session, 1, first_tag=first_tag)
    if env.full:
        thresholds = integ.Thresholds(rtt_floor=FLOOR_PS)
        peer, summary, config = await run_initiator(
            env, 26, exchanges=len(FLOOR_RTTS), rtt_for=lambda index: FLOOR_RTTS[index],
            integrity=thresholds, first_tag=60)
        peer.stop()
        check_summary(env, peer, summary, config, 26)
    ledger = Ledger(env)
    await drain(env)
    ledger.add_records(env.host.records)
    ledger.add(MATCH_DUP=late_follow_ups(env.host.records, 26))
    expected = [1, 1, 1, sum(1 for value in FLOOR_RTTS if value < FLOOR_PS) if env.full else 0]
    counted = [ledger.value(name) for name in regs.INTEG_COUNTERS]
    assert counted == expected, f"flagged records per cause {counted}, expected {expected}"
    await ledger.check("one flagged record per cause")


async def counter_back_to_back(env):
    """An orphan CFO every cycle: bounded while it runs, exact at the stated bound"""
    host = env.host
    await host.wait_sweep()
    timing = ReadTiming(env)
    await timing.calibrate()
    orphan = regs.COUNTER["FTAB_ORPHAN"]
    count = 400
    first = env.clock.now() + 10
    last = first + count - 1
    boundary = last + INCLUDE_CYCLES
    run = cocotb.start_soon(cfo_run(env, 0x5D, first, count))

    # reads back to back while the run goes on and after it, each bounded by the events
    # before it, so that the service is held up by reads until the last one
    samples = []
    while env.clock.now() < boundary - timing.delay - 7:
        value, executed, _ = await timing.read(counter_address(orphan))
        samples.append((executed, value))
    cycles = await run
    assert cycles[-1] == last
    for executed, value in samples:
        low = sum(1 for cycle in cycles if cycle + INCLUDE_CYCLES <= executed)
        high = sum(1 for cycle in cycles if cycle < executed)
        assert low <= value <= high, \
            f"FTAB_ORPHAN reads {value} in cycle {executed}, {low} to {high} expected"
    env.log(f"{len(samples)} reads during {count} orphan CFO values each within its bounds")

    # the read exactly at the bound after the last one sees them all
    value = await timing.read_at(counter_address(orphan), boundary)
    env.log(f"FTAB_ORPHAN reads {value} in cycle {boundary}, {INCLUDE_CYCLES} cycles after "
            f"the last of {count} orphans")
    assert value == count, f"FTAB_ORPHAN reads {value} {INCLUDE_CYCLES} cycles after the " \
        f"last of {count} back-to-back orphan CFO values"

    ledger = Ledger(env)
    ledger.add(FTAB_ORPHAN=count)
    await ledger.check("after the run of orphan CFO values")


async def send_discards(env, session, token, count):
    """TX-done events the matcher discards, as fast as it takes them; returns the last transfer"""
    wanted = len(env.mac.txd.sent) + count
    for _ in range(count):
        await env.mac.txd.send(TxDone(session, token, 0x3E, 0, 0), wait=False)
    while len(env.mac.txd.sent) < wanted:
        await env.clock.cycles(200)
    return env.mac.txd.sent[-1][0] - 1


async def matcher_saturation(env):
    """Stale TX-done events back to back, exact after the bound, then saturated at 65,535"""
    await env.host.wait_sweep()
    ledger = Ledger(env)
    session, token = 44, 200
    kind = {"duplicate": "MATCH_DUP", "stale": "MATCH_STALE",
            "out_of_order": "MATCH_OOO"}[ex.classify(token, 0)]
    assert kind == "MATCH_STALE"

    first = 1000
    last = await send_discards(env, session, token, first)
    sent = env.mac.txd.sent
    gaps = [later[0] - earlier[0] for earlier, later in zip(sent, sent[1:])]
    spacing = {gap: gaps.count(gap) for gap in sorted(set(gaps))}
    env.log(f"{first} stale TX-done events taken by cycle {last}, cycles between them {spacing}")
    ledger.add(MATCH_STALE=first)
    while env.clock.now() < last + MAC_EVENT_MARGIN + INCLUDE_CYCLES:
        await env.clock.cycles(1)
    await ledger.check("back-to-back stale events", settle=0)

    # run past 65,535 and on
    more = MATCH_LIMIT - first + 5
    await send_discards(env, session, token, more)
    ledger.add(MATCH_STALE=more)
    await ledger.check("stale events past the saturation")
    for _ in range(3):
        await env.mac.txd.send(TxDone(session, token, 0x3E, 0, 0))
    await ledger.check("further stale events at saturation")
    value = await env.host.counter("MATCH_STALE")
    assert value == MATCH_LIMIT, f"MATCH_STALE reads {value}"


async def counters_across_reset(env):
    """Reads during the counter sweep, an event in the first cycle after it, reset mid-count"""
    host = env.host
    dut = env.dut
    timing = ReadTiming(env)
    await host.wait_sweep()
    await timing.calibrate()

    # counts before the reset
    ledger = Ledger(env)
    await cfo_run(env, 0x5D, env.clock.now() + 2, 50)
    for _ in range(3):
        await env.mac.txd.send(TxDone(44, 200, 0x3E, 0, 0))
    ledger.add(FTAB_ORPHAN=50, MATCH_STALE=3)
    await ledger.check("before the reset")

    # orphan CFO values every cycle, through the reset and into the first cycle after it
    state = dict(stop=False)

    async def storm():
        while True:
            await RisingEdge(dut.clk)
            if state["stop"]:
                dut.phy_cfo_valid.value = 0
                return
            dut.phy_cfo_valid.value = 1
            dut.phy_cfo_tag.value = 0x5D
            dut.phy_cfo_hz.value = 300

    storm_task = cocotb.start_soon(storm())
    await env.clock.cycles(30)
    env.log("reset while orphan CFO values are counted")
    reset = cocotb.start_soon(env.reset())

    # a stray write response queued during reset leaves in the first cycle after it
    transfers = []
    if env.full:
        await env.clock.cycles(2)
        channel = env.host.ram.b_channel
        response = channel._transaction_obj()
        response.bid = 0
        response.bresp = 0
        channel.send_nowait(response)

        async def watch_b():
            while True:
                await RisingEdge(dut.clk)
                await ReadOnly()
                if read(dut.m_axi_bvalid) and read(dut.m_axi_bready):
                    transfers.append(env.clock.now())

        watcher = cocotb.start_soon(watch_b())
    await reset
    zero = env.clock.reset_cycle
    await RisingEdge(dut.clk)
    state["stop"] = True
    await storm_task

    # reads in the counter sweep answer zero without reading the file
    stray = regs.COUNTER["HOST_STRAY"]
    watched = stray if env.full else regs.COUNTER["FTAB_ORPHAN"]
    samples = []
    for index in (watched, 0, 7, 11, 13, 14, 24, 26, 32, watched):
        value, executed, _ = await timing.read(counter_address(index))
        samples.append((executed - zero, index, value))
    early = [sample for sample in samples if sample[0] < SWEEP_CYCLES]
    assert early, f"no counter read executed within the counter sweep: {samples}"
    env.log(f"{len(early)} counter reads in cycles {early[0][0]} to {early[-1][0]} after reset")

    # the first pass of the service has written every row by cycle 78
    bound = zero + FIRST_PASS_WRITTEN
    if env.full:
        watcher.cancel()
        assert transfers == [zero + 1], \
            f"stray response taken in cycles {[cycle - zero for cycle in transfers]} after " \
            f"reset, meant for cycle 1"
        bound = max(bound, transfers[0] + INCLUDE_CYCLES)
    value = await timing.read_at(counter_address(watched), bound)
    samples.append((bound - zero, watched, value))
    for index in range(COUNTER_SLOTS):
        value, executed, _ = await timing.read(counter_address(index))
        samples.append((executed - zero, index, value))

    # only the stray response counts, once its row is written
    nonzero = [(cycle, label(index), value) for cycle, index, value in samples
               if value and (cycle < SWEEP_CYCLES or index != stray or not env.full)]
    assert not nonzero, f"counters after a reset in mid-count (cycle, name, value): {nonzero}"
    if env.full:
        values = [value for cycle, index, value in samples if index == stray]
        assert values == sorted(values) and set(values) <= {0, 1}, \
            f"HOST_STRAY reads {values} after reset"
        seen = [value for cycle, index, value in samples
                if index == stray and cycle == bound - zero]
        assert seen == [1], f"HOST_STRAY reads {seen} in cycle {bound - zero} after reset, " \
            f"with a stray response in cycle 1"
        status = await host.read32(regs.IRQ_STATUS)
        assert status & regs.IRQ_STRAY, f"IRQ_STATUS {status:#x} without STRAY"
        env.log(f"stray response in cycle 1 after reset counted by cycle {bound - zero}")

    # nothing from before the reset comes back, and counting restarts from zero
    ledger = Ledger(env)
    if env.full:
        ledger.add(HOST_STRAY=1)
    await host.wait_sweep()
    await ledger.check("after the reset and the sweep", settle=4 * SETTLE)
    await cfo_run(env, 0x5D, env.clock.now() + 2, 10)
    for _ in range(2):
        await env.mac.txd.send(TxDone(44, 200, 0x3E, 0, 0))
    ledger.add(FTAB_ORPHAN=10, MATCH_STALE=2)
    await ledger.check("new events after the reset")


async def counter_read_timing(env):
    """A counter read answers one cycle later than another register read"""
    await env.host.wait_sweep()
    timing = ReadTiming(env)
    await timing.calibrate()
    seen = {}
    for name, address in (("ID", regs.ID), ("MATCH_STALE", counter_address(14)),
                          ("STATUS", regs.STATUS), ("INTEG_LEAD", counter_address(32))):
        _, _, latency = await timing.read(address)
        seen[name] = latency
    expected = {"ID": REGISTER_READ_RVALID, "MATCH_STALE": COUNTER_READ_RVALID,
                "STATUS": REGISTER_READ_RVALID, "INTEG_LEAD": COUNTER_READ_RVALID}
    env.log(f"cycles from execution to RVALID: {seen}")
    assert seen == expected, f"RVALID after execution {seen}, expected {expected}"


async def log_counters(env, text):
    seen = await read_all(env)
    env.log(f"{text}: {dict((label(index), value) for index, value in enumerate(seen) if value)}")


def clean_channel(request):
    """One clear path, so that every exchange joins locally and only its report decides"""
    return channels.single_path(3.0, n_fft=64, bw_mhz=20, chains=2, snr_db=30,
                                seed=request.token)


async def abort_two_open(env):
    """An initiator burst aborted with two exchanges open, then a new burst"""
    session = 28
    aborted = []

    async def on_abort(request, token):
        await env.clock.cycles(20)
        before = await sessions.state(env.host, session)
        resp = await sessions.action(env.host, session, sessions.ACTION_ABORT)
        assert resp == 0, f"abort answered {resp}"
        aborted.append((before, token))
        env.log(f"aborted the burst in state {before['state']} with frame {token} in flight "
                f"and the exchange before it waiting for its report")

    # the third frame carries no report, so the second exchange is still open
    peer, summary, config = await run_initiator(env, session, exchanges=4, abort_at=3,
                                                on_abort=on_abort, withhold={2},
                                                channel=clean_channel)
    peer.stop()
    assert aborted, "the burst was not aborted"
    check_summary(env, peer, summary, config, session, aborted=True)
    records = [ex.decode(word) for word in env.host.records]
    ended = sorted((r.token, r.status_name) for r in records
                   if isinstance(r, ex.Record) and r.session == session)
    env.log(f"records of the aborted burst: {ended}")
    assert [status for _, status in ended].count("XST_ABORTED") == 2, f"records {ended}"
    state = await sessions.state(env.host, session)
    assert state["state"] == "idle", f"session after abort: {state}"
    await check_settled(env)

    # let the aborted frame's measurement leave the path, or the next frame is dropped busy
    await wait_measurements(env, 3)

    # a new burst takes an averaging slot and a burst entry again
    try:
        peer, summary, config = await run_initiator(env, session + 1, exchanges=3, first_tag=60,
                                                    channel=clean_channel)
    finally:
        await log_counters(env, "counters after the second burst")
    peer.stop()
    check_summary(env, peer, summary, config, session + 1)
    await check_settled(env)


async def late_report_missing_one(env):
    """Reports one exchange late with one missing, so two exchanges await a report"""
    session = 30

    # the fifth frame carries no report of the fourth, the sixth the report of the fifth
    peer, summary, config = await run_initiator(env, session, exchanges=6, withhold={4},
                                                report_timeout=40000, channel=clean_channel)
    peer.stop()
    check_summary(env, peer, summary, config, session)
    records = [ex.decode(word) for word in env.host.records]
    statuses = sorted((r.token, r.status_name) for r in records
                      if isinstance(r, ex.Record) and r.session == session)
    env.log(f"records: {statuses}")
    assert [status for _, status in statuses] == \
        ["XST_COMPLETE"] * 3 + ["XST_NO_REPORT"] + ["XST_COMPLETE"] * 2, f"records {statuses}"
    assert summary["n_stored"] == 5 and summary["n_dropped"] == 1, \
        f"{summary['n_stored']} stored and {summary['n_dropped']} dropped, expected 5 and 1"
    await check_settled(env)
