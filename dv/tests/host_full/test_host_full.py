"""Host interface tests, AP-full build (ring writer, averaging present)"""

import random

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, with_timeout
from cocotbext.axi.axi_channels import AxiBTransaction

import counter_checks
import handshake_checks
import host_env as env
import integ_checks
from host_env import HostEnv, make_record, value_of

RING_BASE = 0x40000


async def start(dut, seed=None):
    seed = env.seed() if seed is None else seed
    host = HostEnv(dut, seed=seed, full=True)
    await host.reset()
    return host


async def arm_ring(host, log2_size, base=RING_BASE):
    await host.write32(env.RING_BASE_LO, base & 0xFFFFFFFF)
    await host.write32(env.RING_BASE_HI, base >> 32)
    await host.write32(env.RING_SIZE, log2_size)
    await host.write32(env.RING_CTRL, 0x31)


def set_pauses(host, rng, probability=0.3):
    def pauses():
        while True:
            yield rng.random() < probability

    host.ram.aw_channel.set_pause_generator(pauses())
    host.ram.w_channel.set_pause_generator(pauses())
    host.ram.b_channel.set_pause_generator(pauses())


class RingReader:
    """Software side of the ring: waits for the write index and frees slots"""

    def __init__(self, host, log2_size, base=RING_BASE):
        self.host = host
        self.size = 1 << log2_size
        self.base = base
        self.read_index = 0
        self.records = []

    async def drain(self):
        write_index = await self.host.read32(env.RING_WR_INDEX)
        while self.read_index != write_index:
            address = self.base + 32 * self.read_index
            self.records.append(int.from_bytes(self.host.ram.read(address, 32), "little"))
            self.read_index = (self.read_index + 1) % self.size
        await self.host.write32(env.RING_RD_INDEX, self.read_index)


async def produce(host, count, rng, summaries=True):
    """Reserve and send exchange records, with a summary after every few"""
    sent = []
    token = 1
    for number in range(count):
        is_summary = summaries and number % 5 == 4
        await host.reserve(1)
        if is_summary:
            record = make_record(env.REC_SUMMARY, rng.randrange(256), 0, rng)
            host.srec.send(record)
        else:
            record = make_record(env.REC_EXCHANGE, rng.randrange(256), token, rng)
            token = token % 255 + 1
            host.xrec.send(record)
        sent.append(record)
        if rng.random() < 0.3:
            await ClockCycles(host.dut.clk, rng.randint(1, 20))
    return sent


@cocotb.test()
async def test_reset_values(dut):
    """Every register reads its reset value and drives its field"""
    host = await start(dut)
    assert await host.read32(env.ID) == 0x53575246
    assert await host.read32(env.VERSION) == env.VERSION_VALUE
    build = await host.read32(env.BUILD)
    dut._log.info("BUILD %#x", build)
    assert build & 0x7 == 4 and (build >> 4) & 0xF == 11 and (build >> 8) & 0x1FF == 256
    assert (build >> 20) & 0x7 == 0x7
    for address, (_, reset) in sorted({**env.PLAIN, **env.RING_PLAIN}.items()):
        value = await host.read32(address)
        assert value == reset, f"{address:#06x} reads {value:#x}, reset {reset:#x}"
    assert await host.read32(env.TB_INCR_INT) == 2352
    assert await host.read32(env.RING_SIZE) == 8
    assert await host.read32(env.RING_STATUS) == 0x1
    assert await host.read32(env.RING_WR_INDEX) == 0
    assert await host.read32(env.IRQ_STATUS) == 0
    assert await host.read32(env.SPACE) == 0, "the ring is disabled after reset"
    assert await host.read32(env.RESERVED) == 0
    assert value_of(dut.cfg_incr_int) == 2352
    assert value_of(dut.cfg_incr_frac) == 0xF0F0F0F1
    assert value_of(dut.cfg_ingest_enable) == 1 and value_of(dut.cfg_refine_enable) == 1
    assert value_of(dut.cfg_xchg_enable) == 0
    assert value_of(dut.cfg_gap_limit) == 4096 and value_of(dut.cfg_tick) == 42500
    assert value_of(dut.cfg_xchg_timeout) == 4250000
    assert value_of(dut.cfg_refine) == (1 << 24) | (8 << 16) | 2072
    det = env.det_fields(value_of(dut.cfg_det))
    assert det["noise_k"] == 4096 and value_of(dut.cfg_cir) == (512 << 4) | 8
    expected = env.integ_fields(0xF, 24, 250000, (8 << 16) | 64, 0x8000)
    assert {name: det[name] for name in expected} == expected, det
    assert value_of(dut.cfg_rtt_floor_en) == 1 and value_of(dut.cfg_rtt_floor) == 0
    assert value_of(dut.irq) == 0
    dut._log.info("reset values match")


@cocotb.test()
async def test_access_types(dut):
    """Read/write masks, byte strobes, read-only and unmapped addresses"""
    host = await start(dut)
    rng = random.Random(env.seed())
    model = {}
    for address, (mask, _) in env.PLAIN.items():
        value = rng.getrandbits(32)
        await host.write32(address, value)
        model[address] = value & mask
    for address, expected in model.items():
        assert await host.read32(address) == expected, f"{address:#06x}"
    dut._log.info("plain registers read back through their masks")

    # Byte strobes merge into the register
    await host.write32(env.AVG_CARRIER_RECIP, 0x11223344)
    assert await host.write(env.AVG_CARRIER_RECIP, 0xAABBCCDD, strobe=0x4) == env.OKAY
    assert await host.read32(env.AVG_CARRIER_RECIP) == 0x11BB3344
    assert await host.write(env.AVG_CARRIER_RECIP, 0xAABBCCDD, strobe=0x3) == env.OKAY
    assert await host.read32(env.AVG_CARRIER_RECIP) == 0x11BBCCDD

    # Registers that need all strobes
    for address in (env.TB_INCR_INT, env.TB_PHASE_TRIM, env.TB_LOAD_HI):
        before = await host.read32(address)
        assert await host.write(address, 0x1234, strobe=0x1) == env.SLVERR
        assert await host.read32(address) == before
    assert await host.write(env.WIN_TONE, 0x55, strobe=0x1) == env.SLVERR
    assert not host.tone.log, "a refused window write reached the unit"

    # Read-only and unmapped addresses
    for address in (env.ID, env.BUILD, env.STATUS, env.SPACE, env.TIME_LO, env.COUNTER,
                    env.RES_STATUS):
        before = await host.read32(address) if address != env.TIME_LO else None
        assert await host.write(address, 0xFFFFFFFF) == env.SLVERR, f"{address:#06x}"
        if before is not None and address not in (env.STATUS, env.SPACE):
            assert await host.read32(address) == before
    for address in (0x0050, 0x01F0, 0x0458, 0x0590, 0x05FC, 0x0700, 0x1000, 0x2800, 0x6400,
                    0xFFFC, env.RES_DATA):
        value, resp = await host.read(address)
        assert resp == env.SLVERR and value == 0, f"read {address:#06x}"
        assert await host.write(address, 0) == env.SLVERR, f"write {address:#06x}"

    # Unit counters count their events, and the indices without a counter read zero
    counts = {index: 3 + index for index in env.UNIT_COUNTERS}
    await host.send_events(counts)
    await ClockCycles(dut.clk, env.COUNT_LAG)
    for index in range(env.CNT_NUM):
        expected = counts.get(index, 0)
        assert await host.read32(env.COUNTER + 4 * index) == expected, f"counter {index}"
        assert await host.write(env.COUNTER + 4 * index, 1) == env.SLVERR, f"counter {index}"
    dut._log.info("access types checked")


@cocotb.test()
async def test_time_read(dut):
    """The low-word read latches a coherent high word"""
    host = await start(dut)
    host.time_step = 0x7FFF_FFF3
    host.time_base = (1 << 48) - 0x10_0000_0000
    epochs = []
    for number in range(40):
        dut.time_epoch.value = number % 16
        low = await host.read32(env.TIME_LO)
        await ClockCycles(dut.clk, number % 3)
        high = await host.read32(env.TIME_HI)
        value = ((high & 0xFFFF) << 32) | low
        assert value in host.time_seen, f"time {value:#014x} was never shown"
        assert high & 0x0FFF0000 == 0
        epochs.append(high >> 28)
    assert len(set(epochs)) > 4
    dut._log.info("40 coherent time reads, across the 48-bit wrap")


@cocotb.test()
async def test_time_base_commands(dut):
    """Increment commit, phase trim and load strobes"""
    host = await start(dut)
    strobes = {"phase": [], "load": []}

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if value_of(dut.cfg_phase_stb):
                strobes["phase"].append(value_of(dut.cfg_phase_ps))
            if value_of(dut.cfg_load_stb):
                strobes["load"].append(value_of(dut.cfg_load_value))

    cocotb.start_soon(watch())
    await host.write32(env.TB_INCR_FRAC, 0x12345678)
    await ClockCycles(dut.clk, 3)
    assert value_of(dut.cfg_incr_frac) == 0xF0F0F0F1, "a staged fraction took effect alone"
    await host.write32(env.TB_INCR_INT, 2500)
    await ClockCycles(dut.clk, 2)
    assert value_of(dut.cfg_incr_int) == 2500 and value_of(dut.cfg_incr_frac) == 0x12345678
    await host.write32(env.TB_PHASE_TRIM, -1234 & 0xFFFFFFFF)
    await host.write32(env.TB_PHASE_TRIM, 77)
    await host.write32(env.TB_LOAD_LO, 0x89ABCDEF)
    await host.write32(env.TB_LOAD_HI, 0x4567)
    await ClockCycles(dut.clk, 3)
    assert strobes["phase"] == [-1234 & 0xFFFFFFFF, 77], strobes
    assert strobes["load"] == [0x4567_89ABCDEF], strobes
    assert await host.read32(env.TB_PHASE_TRIM) == 77
    assert await host.read32(env.TB_LOAD_HI) == 0x4567
    dut._log.info("time base strobes pulse once per write")


@cocotb.test()
async def test_windows(dut):
    """Window reads and writes through stand-in units that delay the acknowledgment"""
    host = await start(dut)
    rng = random.Random(env.seed())
    units = ((env.WIN_TONE, host.tone, 512), (env.WIN_PULSE, host.pulse, 512),
             (env.WIN_SESSION, host.sess, 2048))
    expected = {}
    for _ in range(60):
        base, unit, words = rng.choice(units)
        word = rng.randrange(words)
        value = rng.getrandbits(32)
        await host.write32(base + 4 * word, value)
        expected[(base, word)] = value
        assert unit.log[-1] == (env.WIN_WRITE, word, value)
    for (base, word), value in expected.items():
        assert await host.read32(base + 4 * word) == value
    dut._log.info("%d window words written and read back", len(expected))

    # Actions go to the scheduler with the session as the address
    await host.write32(env.WIN_ACTION + 4 * 200, 3)
    assert host.sess.log[-1] == (env.WIN_ACTION_OP, 200 * 8, 3)
    value, resp = await host.read(env.WIN_ACTION + 4 * 200)
    assert resp == env.SLVERR and value == 0
    assert host.sess.log[-1][0] == env.WIN_ACTION_OP, "a refused read reached the unit"

    # An error answer gives SLVERR
    host.sess.refuse.add((env.WIN_WRITE, 8 * 17 + 2))
    assert await host.write(env.WIN_SESSION + 32 * 17 + 8, 1) == env.SLVERR
    host.sess.refuse.add((env.WIN_READ, 5))
    value, resp = await host.read(env.WIN_SESSION + 20)
    assert resp == env.SLVERR and value == 0

    # A window write and a window read meeting: the write goes first
    host.tone.log.clear()
    host.pulse.log.clear()
    write = cocotb.start_soon(host.write(env.WIN_TONE + 40, 0xCAFE))
    read = cocotb.start_soon(host.read(env.WIN_PULSE + 8))
    await write
    await read
    order = [entry[0] for entry in host.tone.log + host.pulse.log]
    assert host.tone.log and host.pulse.log and order == [env.WIN_WRITE, env.WIN_READ]

    # A register read completes while a window access waits
    host.tone.max_delay = 60
    write = cocotb.start_soon(host.write(env.WIN_TONE + 44, 0xBEEF))
    await ClockCycles(dut.clk, 4)
    assert await host.read32(env.STATUS) & 0x2, "window access not shown as busy"
    assert not write.done()
    await write
    host.tone.max_delay = 6
    dut._log.info("window ordering, errors and actions checked")


@cocotb.test()
async def test_sweep_holds_windows(dut):
    """Registers answer during the sweep, window requests wait for its end"""
    host = HostEnv(dut, seed=env.seed(), full=True)
    dut.sweep_busy.value = 1
    await host.reset()
    await host.write32(env.IRQ_ENABLE, env.IRQ_SWEEP_DONE)
    assert await host.read32(env.STATUS) & 1
    access = cocotb.start_soon(host.write(env.WIN_SESSION + 4, 0x77))
    for _ in range(50):
        await RisingEdge(dut.clk)
        assert not value_of(dut.sess_req), "window request during the sweep"
    assert await host.read32(env.ID) == 0x53575246
    assert not access.done()
    dut.sweep_busy.value = 0
    resp = await with_timeout(access, 2000, "ns")
    assert resp == env.OKAY and host.sess.log == [(env.WIN_WRITE, 1, 0x77)]
    assert await host.read32(env.IRQ_STATUS) & env.IRQ_SWEEP_DONE
    assert value_of(dut.irq) == 1
    await host.write32(env.IRQ_STATUS, env.IRQ_SWEEP_DONE)
    await RisingEdge(dut.clk)
    assert value_of(dut.irq) == 0
    dut._log.info("window held through the sweep")


@cocotb.test()
async def test_ring_delivery(dut):
    """Records from both ports reach the ring in acceptance order under backpressure"""
    host = await start(dut)
    rng = random.Random(env.seed())
    set_pauses(host, rng)
    log2_size = 4
    await arm_ring(host, log2_size)
    reader = RingReader(host, log2_size)
    producer = cocotb.start_soon(produce(host, 120, rng))
    while not producer.done() or len(reader.records) < 120:
        await ClockCycles(dut.clk, rng.randint(10, 80))
        await reader.drain()
    sent = await producer
    assert sorted(sent) == sorted(host.accepted)
    assert reader.records == host.accepted, "ring order differs from acceptance order"
    exchanges = [(r >> 8 & 0xFF, r >> 16 & 0xFF) for r in host.accepted if r & 0xF == 1]
    assert host.done == exchanges, "exchange-ended pulses do not match the records"
    await ClockCycles(dut.clk, env.COUNT_LAG)
    assert await host.read32(env.COUNTER + 4 * env.CNT_HOST_DELIVERED) == 120
    assert await host.read32(env.COUNTER + 4 * env.CNT_HOST_SUMMARIES) == 24
    assert await host.read32(env.RESERVED) == 0
    dut._log.info("120 records delivered in order")


@cocotb.test()
async def test_ring_responses_in_a_row(dut):
    """Write responses held back and released together are each counted"""
    host = await start(dut)
    rng = random.Random(env.seed())

    # Hold the responses for a while, then let every waiting one through back to back
    def bursts():
        while True:
            for _ in range(rng.randint(20, 60)):
                yield True
            for _ in range(rng.randint(2, 8)):
                yield False

    host.ram.b_channel.set_pause_generator(bursts())
    log2_size = 6
    await arm_ring(host, log2_size)
    reader = RingReader(host, log2_size)
    producer = cocotb.start_soon(produce(host, 60, rng, summaries=False))
    while not producer.done() or len(reader.records) < 60:
        await ClockCycles(dut.clk, 50)
        await reader.drain()
    await producer
    assert reader.records == host.accepted
    in_a_row = sum(1 for first, second in zip(host.delivered, host.delivered[1:])
                   if second == first + 1)
    dut._log.info("%d of 60 deliveries in the cycle after another", in_a_row)
    assert in_a_row >= 10, "too few deliveries in a row to test the counter's pending count"
    await ClockCycles(dut.clk, env.COUNT_LAG)
    assert await host.read32(env.COUNTER + 4 * env.CNT_HOST_DELIVERED) == 60


@cocotb.test()
async def test_ring_offer_during_copy(dut):
    """A summary offered while an exchange record is being copied waits for it, both intact"""
    host = await start(dut)
    rng = random.Random(env.seed())
    log2_size = 3
    await arm_ring(host, log2_size)
    reader = RingReader(host, log2_size)
    await host.reserve(2)
    exchange = make_record(env.REC_EXCHANGE, 7, 9, rng)
    summary = make_record(env.REC_SUMMARY, 7, 0, rng)
    host.xrec.send(exchange)
    for _ in range(3):
        await RisingEdge(dut.clk)
    host.srec.send(summary)
    for _ in range(200):
        await ClockCycles(dut.clk, 10)
        await reader.drain()
        if len(reader.records) == 2:
            break
    assert host.accepted == [exchange, summary], "the summary was taken before the exchange"
    assert reader.records == [exchange, summary], "a record was corrupted in the ring"
    dut._log.info("summary offered during a copy waited, both records intact")


@cocotb.test()
async def test_ring_full_pauses(dut):
    """Space runs out with the ring full and reserved, and no record is dropped"""
    host = await start(dut)
    rng = random.Random(env.seed())
    log2_size = 3
    await arm_ring(host, log2_size)
    assert await host.read32(env.SPACE) == 7
    await host.reserve(3)
    await RisingEdge(dut.clk)
    assert value_of(dut.space) == 4
    await host.reserve(4)
    await RisingEdge(dut.clk)
    assert value_of(dut.space) == 0
    for number in range(7):
        host.xrec.send(make_record(env.REC_EXCHANGE, 9, number + 1, rng))
    await host.wait_for(lambda: host.xrec.idle(), what="records accepted")
    await ClockCycles(dut.clk, 50)
    assert await host.read32(env.RING_WR_INDEX) == 7
    assert await host.read32(env.SPACE) == 0 and await host.read32(env.RESERVED) == 0
    waiter = cocotb.start_soon(host.reserve(2))
    await ClockCycles(dut.clk, 100)
    assert not waiter.done(), "a reservation passed a full ring"
    reader = RingReader(host, log2_size)
    await reader.drain()
    await with_timeout(waiter, 1000, "ns")
    assert reader.records == host.accepted
    await RisingEdge(dut.clk)
    assert value_of(dut.space) == 5
    await host.write32(env.RING_CTRL, 0x30)
    assert await host.read32(env.SPACE) == 0, "space offered with the ring disabled"
    dut._log.info("full ring paused reservations")


@cocotb.test()
async def test_ring_error(dut):
    """An error response stops the writer, and clearing it resends the failed record"""
    host = await start(dut)
    rng = random.Random(env.seed())
    log2_size = 5
    failed_slot = 6
    failures = {"left": 1}
    original = host.ram._write

    async def faulty_write(address, data):
        if address == RING_BASE + 32 * failed_slot and failures["left"]:
            failures["left"] -= 1
            raise IOError("injected")
        await original(address, data)

    host.ram._write = faulty_write
    await host.write32(env.IRQ_ENABLE, env.IRQ_RING_ERROR)
    await arm_ring(host, log2_size)
    await host.reserve(12)
    for number in range(12):
        host.xrec.send(make_record(env.REC_EXCHANGE, 3, number + 1, rng))
    dut._log.info("12 records reserved and sent, waiting for the error")
    await host.wait_for(lambda: value_of(dut.irq) == 1, what="ring error interrupt")
    dut._log.info("ring error interrupt")
    await ClockCycles(dut.clk, 50)
    status = await host.read32(env.RING_STATUS)
    assert status & 0x2 and (status >> 8) & 0x3 == env.SLVERR and not status & 0x4
    assert await host.read32(env.RING_WR_INDEX) == failed_slot
    assert await host.read32(env.COUNTER + 4 * env.CNT_HOST_RING_ERR) == 1
    assert await host.read32(env.SPACE) == 0
    assert status & 0x1, "writer not idle after the error"
    await host.write32(env.RING_STATUS, 0x2)
    await host.write32(env.IRQ_STATUS, env.IRQ_RING_ERROR)
    await host.wait_for(lambda: not host.xrec.queue, what="records accepted")
    reader = RingReader(host, log2_size)
    for _ in range(20):
        await ClockCycles(dut.clk, 20)
        await reader.drain()
    assert reader.records == host.accepted, "records lost or reordered after the error"
    assert len(reader.records) == 12
    dut._log.info("error stopped the ring, clear resent from slot %d", failed_slot)


@cocotb.test()
async def test_ring_error_stops_at_once(dut):
    """No burst starts in the cycle of an error response or later, with bursts in flight"""
    host = await start(dut)
    ring = dut.u_host.g_ring.u_ring
    failing = {"address": None}
    original = host.ram._write

    async def faulty_write(address, data):
        if address == failing["address"]:
            failing["address"] = None
            raise IOError("injected")
        await original(address, data)

    host.ram._write = faulty_write
    state = {"stopped": False, "awvalid": 0, "met": 0, "late": []}

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not value_of(dut.rst_n):
                state.update(stopped=False, awvalid=0)
                continue
            awvalid = value_of(dut.m_axi_awvalid)
            if awvalid and not state["awvalid"] and state["stopped"]:
                state["late"].append(host.cycle)
            state["awvalid"] = awvalid
            if value_of(ring.error_rsp):
                waiting = value_of(ring.issue_q) != value_of(ring.tail_q)
                if waiting and not value_of(ring.bursting) and value_of(ring.slot_free):
                    state["met"] += 1
            state["stopped"] = bool(value_of(ring.error_q) or value_of(ring.error_rsp))

    cocotb.start_soon(watch())

    # Hold the responses of two bursts, the first failing, and let them go at every offset
    # from the third record's arrival
    for offset in range(14):
        await host.reset()
        await arm_ring(host, 4)
        host.ram.b_channel.pause = True
        failing["address"] = RING_BASE
        await host.reserve(3)
        for number in range(2):
            host.xrec.send(make_record(env.REC_EXCHANGE, 5, number + 1, host.rng))
        await host.wait_for(lambda: value_of(ring.inflight_q) == 2 and not value_of(ring.bursting),
                            limit=200, what="two bursts in flight")
        host.xrec.send(make_record(env.REC_EXCHANGE, 5, 3, host.rng))
        await ClockCycles(dut.clk, offset)
        host.ram.b_channel.pause = False
        await ClockCycles(dut.clk, 40)
        status = await host.read32(env.RING_STATUS)
        assert status & 0x2, f"offset {offset}: no error after the failed burst"
        assert await host.read32(env.RING_WR_INDEX) == 0
    dut._log.info("%d error responses met a record ready to start", state["met"])
    assert state["met"], "no error response arrived in a cycle that could start a burst"
    assert not state["late"], f"bursts started after an error response, cycles {state['late']}"


@cocotb.test()
async def test_ring_disable_drains(dut):
    """Clearing the enable finishes the bursts in flight and reports idle"""
    host = await start(dut)
    rng = random.Random(env.seed())
    set_pauses(host, rng, 0.6)
    log2_size = 6
    await arm_ring(host, log2_size)
    await host.write32(env.IRQ_ENABLE, env.IRQ_RING_IDLE)
    producer = cocotb.start_soon(produce(host, 30, rng, summaries=False))
    await ClockCycles(dut.clk, 60)
    await host.write32(env.RING_CTRL, 0x30)
    await host.wait_for(lambda: value_of(dut.irq) == 1, what="ring idle interrupt")
    assert await host.read32(env.RING_STATUS) & 0x1
    assert await host.write(env.RING_SIZE, 5) == env.OKAY
    assert await host.write(env.RING_SIZE, 17) == env.SLVERR
    assert await host.write(env.RING_SIZE, log2_size) == env.OKAY
    written = await host.read32(env.RING_WR_INDEX)
    assert written == 0, "a size write resets the indices"
    await host.write32(env.IRQ_STATUS, env.IRQ_RING_IDLE)
    await host.write32(env.RING_CTRL, 0x31)
    assert await host.write(env.RING_BASE_LO, 0) == env.SLVERR
    assert await host.write(env.RING_SIZE, 5) == env.SLVERR
    reader = RingReader(host, log2_size)
    await producer
    await host.wait_for(lambda: host.xrec.idle(), what="records accepted")
    for _ in range(10):
        await ClockCycles(dut.clk, 40)
        await reader.drain()
    assert await host.read32(env.RES_STATUS) == 0, "records left in the host"
    dut._log.info("ring drained; %d records after the restart", len(reader.records))
    assert reader.records and len(host.accepted) == 30
    assert reader.records == host.accepted[len(host.accepted) - len(reader.records):]


@cocotb.test()
async def test_irq_coalesce_count(dut):
    """The records cause waits for COAL_COUNT deliveries"""
    host = await start(dut)
    rng = random.Random(env.seed())
    await host.write32(env.COAL_COUNT, 4)
    await host.write32(env.COAL_TIME, 0)
    await host.write32(env.IRQ_ENABLE, env.IRQ_RECORDS)
    await arm_ring(host, 6)
    await produce(host, 3, rng, summaries=False)
    await ClockCycles(dut.clk, 100)
    assert await host.read32(env.RING_WR_INDEX) == 3
    assert value_of(dut.irq) == 0, "interrupt before the count was reached"
    await produce(host, 1, rng, summaries=False)
    await host.wait_for(lambda: value_of(dut.irq) == 1, limit=200, what="records interrupt")
    await host.write32(env.IRQ_STATUS, env.IRQ_RECORDS)
    await produce(host, 3, rng, summaries=False)
    await ClockCycles(dut.clk, 100)
    assert value_of(dut.irq) == 0
    await produce(host, 1, rng, summaries=False)
    await host.wait_for(lambda: value_of(dut.irq) == 1, limit=200, what="second interrupt")
    dut._log.info("count coalescing at 4 records")


@cocotb.test()
async def test_irq_coalesce_timeout(dut):
    """A lone record raises the records cause after COAL_TIME cycles"""
    host = await start(dut)
    rng = random.Random(env.seed())
    timeout = 300
    await host.write32(env.COAL_COUNT, 100)
    await host.write32(env.COAL_TIME, timeout)
    await host.write32(env.IRQ_ENABLE, env.IRQ_RECORDS)
    await arm_ring(host, 6)
    host.delivered.clear()
    await produce(host, 1, rng, summaries=False)
    await host.wait_for(lambda: host.delivered, what="write response")
    start_cycle = host.delivered[0]
    await host.wait_for(lambda: value_of(dut.irq) == 1, limit=2 * timeout, what="timeout irq")
    waited = host.cycle - start_cycle
    dut._log.info("interrupt %d cycles after delivery, COAL_TIME %d", waited, timeout)
    assert timeout - 2 <= waited <= timeout + 3


@cocotb.test()
async def test_drop_threshold(dut):
    """A drop counter reaching DROP_THRESH raises the drop cause once"""
    host = await start(dut)
    await host.write32(env.DROP_THRESH, 10)
    await host.write32(env.IRQ_ENABLE, env.IRQ_DROP)
    await host.send_events({3: 9, 12: 500})
    await ClockCycles(dut.clk, env.COUNT_LAG + 1)
    assert value_of(dut.irq) == 0
    await host.send_events({3: 1})
    await ClockCycles(dut.clk, env.COUNT_LAG + 1)
    assert value_of(dut.irq) == 1
    await host.write32(env.IRQ_STATUS, env.IRQ_DROP)
    await host.send_events({3: 1})
    await ClockCycles(dut.clk, env.COUNT_LAG + 1)
    assert value_of(dut.irq) == 0, "the cause was raised again above the threshold"
    assert await host.read32(env.COUNTER + 4 * 3) == 11
    assert await host.read32(env.COUNTER + 4 * 12) == 500
    dut._log.info("drop threshold crossing checked")


@cocotb.test()
async def test_reset_mid_burst_and_stray(dut):
    """Reset with bursts in flight, then a stray response, then the first-cycle access"""
    host = await start(dut)
    rng = random.Random(env.seed())
    set_pauses(host, rng, 0.7)
    await arm_ring(host, 5)
    producer = cocotb.start_soon(produce(host, 20, rng, summaries=False))
    await host.wait_for(lambda: value_of(dut.m_axi_awvalid) == 1, what="a burst")
    await ClockCycles(dut.clk, 3)
    producer.cancel()
    host.xrec.clear()
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    for signal in ("s_axil_awready", "s_axil_wready", "s_axil_arready", "xrec_ready",
                   "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "space", "irq"):
        assert value_of(getattr(dut, signal)) == 0, f"{signal} during reset"
    await ClockCycles(dut.clk, 3)

    # Present a read in the first cycle after reset
    dut.s_axil_araddr.value = env.ID
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    dut.rst_n.value = 1
    await ReadOnly()
    assert value_of(dut.s_axil_arready) == 1, "AR not ready in the first cycle after reset"
    await RisingEdge(dut.clk)
    dut.s_axil_arvalid.value = 0
    await host.wait_for(lambda: value_of(dut.s_axil_rvalid), limit=10, what="read data")
    assert value_of(dut.s_axil_rdata) == 0x53575246
    await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 2)
    host.axil.read_if.r_channel.clear()
    assert await host.read32(env.RING_CTRL) & 1 == 0, "ring enabled after reset"
    assert await host.read32(env.SPACE) == 0

    # A response with nothing outstanding is ignored and counted
    await host.write32(env.IRQ_ENABLE, env.IRQ_STRAY)
    host.ram.b_channel.clear()
    await host.ram.b_channel.send(AxiBTransaction(bid=0, bresp=0))
    await host.wait_for(lambda: value_of(dut.irq) == 1, limit=100, what="stray interrupt")
    await ClockCycles(dut.clk, env.COUNT_LAG)
    assert await host.read32(env.COUNTER + 4 * env.CNT_HOST_STRAY) == 1
    assert await host.read32(env.RING_WR_INDEX) == 0
    assert await host.read32(env.RING_STATUS) & 0x3 == 0x1
    dut._log.info("reset mid-burst and stray response handled")


@cocotb.test()
async def test_read_meets_write(dut):
    """A read executing with a write to the same register returns the old value"""
    host = await start(dut)
    same_cycle = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            if value_of(dut.u_host.wr_reg) and value_of(dut.u_host.rd_reg):
                same_cycle.append(host.cycle)

    cocotb.start_soon(watch())
    for old, new in ((32, 0x55), (0x55, 0x7)):
        write = cocotb.start_soon(host.write(env.AVG_TRIM, new))
        read = cocotb.start_soon(host.read(env.AVG_TRIM))
        assert await write == env.OKAY
        value, resp = await read
        assert resp == env.OKAY and value == old, f"read {value:#x}, old {old:#x}"
        assert await host.read32(env.AVG_TRIM) == new
    assert len(same_cycle) == 2, "the read and the write did not execute together"
    dut._log.info("read beside a write returned the old value")


@cocotb.test()
async def test_random_traffic(dut):
    """Concurrent random reads and writes under random valid and ready delays"""
    host = await start(dut)
    rng = random.Random(env.seed())

    def pauses(probability):
        while True:
            yield rng.random() < probability

    for channel in (host.axil.write_if.aw_channel, host.axil.write_if.w_channel,
                    host.axil.write_if.b_channel, host.axil.read_if.ar_channel,
                    host.axil.read_if.r_channel):
        channel.set_pause_generator(pauses(0.4))
    writable = [address for address in env.PLAIN if address != env.IRQ_ENABLE]
    model = {address: reset for address, (_, reset) in env.PLAIN.items()}
    windows = {}

    async def writer():
        for _ in range(150):
            if rng.random() < 0.3:
                word = rng.randrange(512)
                value = rng.getrandbits(32)
                await host.write32(env.WIN_PULSE + 4 * word, value)
                windows[word] = value
            else:
                address = rng.choice(writable)
                value = rng.getrandbits(32)
                await host.write32(address, value)
                model[address] = value & env.PLAIN[address][0]

    async def reader():
        for _ in range(150):
            address = rng.choice((env.ID, env.VERSION, env.BUILD, env.WIN_TONE + 4 * rng.randrange(8)))
            value, resp = await host.read(address)
            assert resp == env.OKAY
            if address == env.ID:
                assert value == 0x53575246

    write_task = cocotb.start_soon(writer())
    read_task = cocotb.start_soon(reader())
    await write_task
    await read_task
    for address, expected in model.items():
        assert await host.read32(address) == expected, f"{address:#06x}"
    for word, expected in windows.items():
        assert await host.read32(env.WIN_PULSE + 4 * word) == expected
    dut._log.info("300 concurrent accesses under random stalls, state matches")


@cocotb.test()
async def test_table_clear(dut):
    """The table reads as cleared after reset, and a host access waits for the clear"""
    host = HostEnv(dut, seed=env.seed(), full=True)
    rng = random.Random(env.seed())
    await host.reset()
    # Give every entry a value, then reset again with the table full
    for entry in range(16):
        await host.write32(env.RX_CAL + 4 * entry, rng.getrandbits(16))
    for number in range(8):
        await host.write32(env.MAP_CTRL + 8 * number, 0x1FFF00F1)
        await host.write32(env.MAP_SIZE + 8 * number, rng.getrandbits(32))
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    dut._log.info("reset with every entry written")

    # A register read issued at once completes only after the clear
    start_cycle = host.cycle
    access = cocotb.start_soon(host.read(env.MAP_CTRL + 8 * 5))
    entries = list(range(env.TBL_ENTRIES))
    rng.shuffle(entries)
    while entries:
        requests = {port: entries.pop() for port in range(4) if entries}
        results = await env.table_reads(dut, requests)
        for port, (_, word) in results.items():
            assert word == 0, f"{env.TBL_PORTS[port]} read {word:#x} from entry {requests[port]}"
    value, resp = await with_timeout(access, 2000, "ns")
    assert resp == env.OKAY and value == 0, f"MAP_CTRL 5 read {value:#x} resp {resp}"
    assert host.cycle - start_cycle >= env.TBL_CLEAR_CYCLES, "register read ahead of the clear"
    for entry in range(16):
        assert await host.read32(env.RX_CAL + 4 * entry) == 0
    for number in range(8):
        assert await host.read32(env.MAP_CTRL + 8 * number) == 0
        assert await host.read32(env.MAP_SIZE + 8 * number) == 0
    dut._log.info("every entry cleared, every map invalid")


@cocotb.test()
async def test_table_ports(dut):
    """Register writes reach the read ports, in priority order, one cycle after each grant"""
    host = await start(dut)
    rng = random.Random(env.seed() + 7)
    expected = [0] * env.TBL_ENTRIES
    ctrl = [0] * 8
    size = [0] * 8
    await ClockCycles(dut.clk, env.TBL_CLEAR_CYCLES)

    # Write every register, some through partial strobes
    for entry in range(16):
        value = rng.getrandbits(32)
        strobe = rng.choice([0xF, 0x1, 0x2, 0x3, 0xC])
        resp = await host.write(env.RX_CAL + 4 * entry, value, strobe)
        assert resp == env.OKAY
        mask = sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1) & 0xFFFF
        expected[entry] = value & mask
    for number in range(8):
        for _ in range(2):
            value = rng.getrandbits(32)
            strobe = rng.choice([0xF, 0x1, 0x4, 0x8, 0x3, 0xC])
            mask = sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)
            assert await host.write(env.MAP_CTRL + 8 * number, value, strobe) == env.OKAY
            ctrl[number] = (ctrl[number] & ~mask | value & mask) & 0x1FFF00F1
            value = rng.getrandbits(32)
            assert await host.write(env.MAP_SIZE + 8 * number, value, strobe) == env.OKAY
            size[number] = (size[number] & ~mask | value & mask) & 0x07FF0FFF
        expected[env.TBL_MAP_BASE + number] = env.map_word(ctrl[number], size[number])
    for entry in range(16):
        assert await host.read32(env.RX_CAL + 4 * entry) == expected[entry]
    for number in range(8):
        assert await host.read32(env.MAP_CTRL + 8 * number) == ctrl[number]
        assert await host.read32(env.MAP_SIZE + 8 * number) == size[number]
    dut._log.info("registers read back through the table")

    # Requests raised together are granted one a cycle, admission first
    for _ in range(40):
        requests = {port: rng.randrange(env.TBL_ENTRIES) for port in range(4)
                    if rng.random() < 0.7}
        if not requests:
            continue
        results = await env.table_reads(dut, requests)
        order = sorted(requests)
        for rank, port in enumerate(order):
            grant_cycle, word = results[port]
            assert grant_cycle == rank, f"{env.TBL_PORTS[port]} granted in cycle {grant_cycle}"
            assert word == expected[requests[port]], \
                f"{env.TBL_PORTS[port]} read {word:#x} from entry {requests[port]}"
        await ClockCycles(dut.clk, rng.randint(0, 2))
    dut._log.info("grants in priority order with the written words")

    # A register read waits while the units keep the port busy
    access = cocotb.start_soon(host.read(env.RX_CAL + 4 * 3))
    dut.tbl_req.value = 0b0001
    dut.tbl_index.value = 1
    for _ in range(60):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert value_of(dut.tbl_gnt) == 1, "admission not granted in the cycle it asked"
    await RisingEdge(dut.clk)
    assert not access.done(), "register read granted over the units"
    dut.tbl_req.value = 0
    value, resp = await with_timeout(access, 2000, "ns")
    assert resp == env.OKAY and value == expected[3]
    dut._log.info("host access served after the units")


@cocotb.test()
async def test_integrity_registers(dut):
    """Integrity thresholds and enables: reset values, read-back, strobes and the fields driven"""
    host = await start(dut)
    await integ_checks.check_registers(host, full=True)


@cocotb.test()
async def test_integrity_counters(dut):
    """Counters 32 to 35 count each cause of every accepted exchange record, not summaries"""
    host = await start(dut)
    await arm_ring(host, 7)
    await integ_checks.check_counters(host, full=True)


@cocotb.test()
async def test_integrity_interrupt(dut):
    """The INTEGRITY cause: set per flagged record, masked, cleared by writing one, reset"""
    host = await start(dut)
    await arm_ring(host, 7)
    await integ_checks.check_interrupt(host, full=True)


@cocotb.test()
async def test_counter_fastest_back_to_back(dut):
    """Every unit counter at its fastest under back-to-back counter reads"""
    host = await start(dut)
    await ClockCycles(dut.clk, env.COUNTER_SWEEP_CYCLES)
    await counter_checks.check_fastest_back_to_back(host)


@cocotb.test()
async def test_counter_read_in_sweep(dut):
    """A counter read in the sweep answers zero, an event in the first cycle is counted"""
    host = await start(dut)
    await counter_checks.check_read_in_sweep(host)


@cocotb.test()
async def test_counter_reset_mid_count(dut):
    """Reset while the counters take events clears them all"""
    host = await start(dut)
    await counter_checks.check_reset_mid_count(host)


@cocotb.test()
async def test_counter_drop_cause(dut):
    """The drop cause at the threshold crossing and at the wrap"""
    host = await start(dut)
    await ClockCycles(dut.clk, env.COUNT_FIRST_CYCLE)
    await counter_checks.check_drop_cause(host)


@cocotb.test()
async def test_counter_match_saturation(dut):
    """The matcher's counters saturate at 65,535"""
    host = await start(dut)
    await ClockCycles(dut.clk, env.COUNT_FIRST_CYCLE)
    await counter_checks.check_match_saturation(host)


@cocotb.test()
async def test_valids_in_reset(dut):
    """Every valid and ready is low from the moment rst_n falls, with transfers waiting"""
    host = await start(dut)
    await handshake_checks.check_valids_in_reset(host)


@cocotb.test()
async def test_power_up_valids(dut):
    """Flops holding a transfer before the first reset edge drive no valid"""
    host = await start(dut)
    await handshake_checks.check_power_up_state(host)


@cocotb.test()
async def test_request_hold(dut):
    """Calibration, table and window reads keep every field while a write's data arrives"""
    host = await start(dut)
    await handshake_checks.check_request_hold(host)
