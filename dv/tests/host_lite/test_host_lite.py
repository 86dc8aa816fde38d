"""Host interface tests, AP-lite build (result FIFO, no averaging)"""

import os
import random
import sys

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, with_timeout

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "host_full"))

import counter_checks  # noqa: E402
import handshake_checks  # noqa: E402
import host_env as env  # noqa: E402
import integ_checks  # noqa: E402
from host_env import HostEnv, make_record, value_of  # noqa: E402

FIFO_RECORDS = 32


async def start(dut):
    host = HostEnv(dut, seed=env.seed(), full=False)
    await host.reset()
    return host


async def read_record(host):
    """Read one record as eight words, or None when no whole record is ready"""
    status = await host.read32(env.RES_STATUS)
    if status & 0xFFFF == 0:
        return None
    assert (status >> 16) & 0x7 == 0
    words = []
    for index in range(8):
        address = env.RES_DATA + 4 * (index if host.rng.random() < 0.5 else 0)
        words.append(await host.read32(address))
    return sum(word << (32 * index) for index, word in enumerate(words))


async def produce(host, count, rng):
    sent = []
    for number in range(count):
        await host.reserve(1)
        record = make_record(env.REC_EXCHANGE, rng.randrange(64), number % 255 + 1, rng)
        host.xrec.send(record)
        sent.append(record)
        if rng.random() < 0.3:
            await ClockCycles(host.dut.clk, rng.randint(1, 30))
    return sent


@cocotb.test()
async def test_lite_reset_values(dut):
    """Build, space and the registers AP-lite does not map"""
    host = await start(dut)
    build = await host.read32(env.BUILD)
    assert build & 0x7 == 2 and (build >> 4) & 0xF == 10 and (build >> 8) & 0x1FF == 64
    assert (build >> 20) & 0x7 == 0
    assert await host.read32(env.SPACE) == FIFO_RECORDS
    assert await host.read32(env.RES_STATUS) == 0
    for address in (env.RING_CTRL, env.RING_STATUS, env.RING_BASE_LO, env.RING_BASE_HI,
                    env.RING_SIZE, env.RING_WR_INDEX, env.RING_RD_INDEX):
        value, resp = await host.read(address)
        assert resp == env.SLVERR and value == 0, f"{address:#06x}"
        assert await host.write(address, 1) == env.SLVERR
    assert await host.write(env.RES_DATA, 1) == env.SLVERR
    assert value_of(dut.srec_ready) == 0, "summary port ready without averaging"
    assert value_of(dut.m_axi_awvalid) == 0 and value_of(dut.m_axi_bready) == 0
    value, resp = await host.read(env.RES_DATA)
    assert resp == env.OKAY and value == 0, "empty FIFO read"
    dut._log.info("AP-lite map checked")


@cocotb.test()
async def test_lite_session_range(dut):
    """Sessions beyond the build are refused without a request"""
    host = await start(dut)
    await host.write32(env.WIN_SESSION + 32 * 63 + 28, 0x1234)
    assert host.sess.log[-1] == (env.WIN_WRITE, 63 * 8 + 7, 0x1234)
    assert await host.read32(env.WIN_SESSION + 32 * 63 + 28) == 0x1234
    count = len(host.sess.log)
    assert await host.write(env.WIN_SESSION + 32 * 64, 1) == env.SLVERR
    assert await host.write(env.WIN_ACTION + 4 * 64, 1) == env.SLVERR
    value, resp = await host.read(env.WIN_SESSION + 32 * 200)
    assert resp == env.SLVERR and value == 0
    assert len(host.sess.log) == count
    await host.write32(env.WIN_ACTION + 4 * 63, 2)
    assert host.sess.log[-1] == (env.WIN_ACTION_OP, 63 * 8, 2)
    dut._log.info("session window limited to 64 sessions")


@cocotb.test()
async def test_lite_fifo_delivery(dut):
    """Records come out of the FIFO whole and in order while the reader lags"""
    host = await start(dut)
    rng = random.Random(env.seed())
    producer = cocotb.start_soon(produce(host, 100, rng))
    received = []
    while not producer.done() or len(received) < 100:
        await ClockCycles(dut.clk, rng.randint(0, 150))
        for _ in range(rng.randint(1, 6)):
            record = await read_record(host)
            if record is None:
                break
            received.append(record)
    sent = await producer
    assert received == sent == host.accepted
    assert host.done == [(r >> 8 & 0xFF, r >> 16 & 0xFF) for r in sent]
    assert await host.read32(env.SPACE) == FIFO_RECORDS
    await ClockCycles(dut.clk, env.COUNT_LAG)
    assert await host.read32(env.COUNTER + 4 * env.CNT_HOST_DELIVERED) == 100
    dut._log.info("100 records read from the FIFO in order")


@cocotb.test()
async def test_lite_fifo_full_pauses(dut):
    """A full FIFO with every record reserved offers no space"""
    host = await start(dut)
    rng = random.Random(env.seed())
    await host.reserve(32)
    await RisingEdge(dut.clk)
    assert value_of(dut.space) == 0
    sent = [make_record(env.REC_EXCHANGE, 5, n + 1, rng) for n in range(FIFO_RECORDS)]
    for record in sent:
        host.xrec.send(record)
    await host.wait_for(lambda: host.xrec.idle(), limit=5000, what="records accepted")
    await ClockCycles(dut.clk, 20)
    assert await host.read32(env.RES_STATUS) == FIFO_RECORDS
    waiter = cocotb.start_soon(host.reserve(1))
    await ClockCycles(dut.clk, 100)
    assert not waiter.done()
    first = await read_record(host)
    await with_timeout(waiter, 1000, "ns")
    received = [first]
    while len(received) < FIFO_RECORDS:
        received.append(await read_record(host))
    assert received == sent
    dut._log.info("full FIFO paused the reservation until a record was read")


@cocotb.test()
async def test_lite_partial_read_status(dut):
    """The word index shows a partly read record"""
    host = await start(dut)
    rng = random.Random(env.seed())
    await host.reserve(2)
    first = make_record(env.REC_EXCHANGE, 1, 1, rng)
    second = make_record(env.REC_EXCHANGE, 1, 2, rng)
    host.xrec.send(first)
    host.xrec.send(second)
    await host.wait_for(lambda: host.xrec.idle(), what="records accepted")
    await ClockCycles(dut.clk, 20)
    words = [await host.read32(env.RES_DATA) for _ in range(3)]
    assert await host.read32(env.RES_STATUS) == (3 << 16) | 2
    words += [await host.read32(env.RES_DATA + 4 * n) for n in range(3, 8)]
    assert sum(w << (32 * n) for n, w in enumerate(words)) == first
    assert await host.read32(env.RES_STATUS) == 1
    assert await read_record(host) == second
    dut._log.info("partial read shown in RES_STATUS")


@cocotb.test()
async def test_lite_coalesce(dut):
    """Count and time coalescing on FIFO delivery"""
    host = await start(dut)
    rng = random.Random(env.seed())
    await host.write32(env.COAL_COUNT, 3)
    await host.write32(env.COAL_TIME, 0)
    await host.write32(env.IRQ_ENABLE, env.IRQ_RECORDS)
    await produce(host, 2, rng)
    await ClockCycles(dut.clk, 60)
    assert value_of(dut.irq) == 0
    await produce(host, 1, rng)
    await host.wait_for(lambda: value_of(dut.irq) == 1, limit=100, what="count interrupt")
    await host.write32(env.IRQ_STATUS, env.IRQ_RECORDS)
    await host.write32(env.COAL_TIME, 150)
    host.delivered.clear()
    await produce(host, 1, rng)
    await host.wait_for(lambda: host.delivered, what="delivery")
    start_cycle = host.delivered[0]
    await host.wait_for(lambda: value_of(dut.irq) == 1, limit=400, what="time interrupt")
    waited = host.cycle - start_cycle
    dut._log.info("time interrupt %d cycles after delivery", waited)
    assert 148 <= waited <= 153


@cocotb.test()
async def test_lite_reset_mid_traffic(dut):
    """Reset with records in the FIFO and a read waiting, then the first-cycle write"""
    host = await start(dut)
    rng = random.Random(env.seed())
    producer = cocotb.start_soon(produce(host, 10, rng))
    await ClockCycles(dut.clk, 150)
    producer.cancel()
    host.xrec.clear()
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    assert value_of(dut.space) == 0 and value_of(dut.xrec_ready) == 0

    # Present a write in the first cycle after reset
    dut.s_axil_awaddr.value = env.COAL_COUNT
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = 0x5A
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    dut.s_axil_bready.value = 1
    dut.rst_n.value = 1
    await ReadOnly()
    assert value_of(dut.s_axil_awready) == 1 and value_of(dut.s_axil_wready) == 1
    await RisingEdge(dut.clk)
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    await host.wait_for(lambda: value_of(dut.s_axil_bvalid), limit=10, what="write response")
    assert value_of(dut.s_axil_bresp) == env.OKAY
    await ClockCycles(dut.clk, 3)
    host.axil.write_if.b_channel.clear()
    assert await host.read32(env.COAL_COUNT) == 0x5A
    assert await host.read32(env.RES_STATUS) == 0, "records survived the reset"
    assert await host.read32(env.SPACE) == FIFO_RECORDS
    assert await host.read32(env.RESERVED) == 0
    host.accepted.clear()
    host.done.clear()
    sent = await produce(host, 3, rng)
    await ClockCycles(dut.clk, 40)
    assert [await read_record(host) for _ in range(3)] == sent
    dut._log.info("reset mid-traffic, first-cycle write and restart checked")


async def drain_fifo(host):
    """Read every whole record out of the FIFO"""
    while await read_record(host) is not None:
        pass


@cocotb.test()
async def test_lite_integrity_registers(dut):
    """AP-lite integrity registers: no RTT floor, whose enable and threshold read zero"""
    host = await start(dut)
    await integ_checks.check_registers(host, full=False)


@cocotb.test()
async def test_lite_integrity_counters(dut):
    """Counters 32 to 34 count each cause, counter 35 reads zero in AP-lite"""
    host = await start(dut)
    await integ_checks.check_counters(host, full=False, count=24,
                                      drain=lambda: drain_fifo(host))


@cocotb.test()
async def test_lite_integrity_interrupt(dut):
    """The INTEGRITY cause in AP-lite"""
    host = await start(dut)
    await integ_checks.check_interrupt(host, full=False, drain=lambda: drain_fifo(host))


@cocotb.test()
async def test_lite_counter_rows(dut):
    """Unit counters count their events, and the averaging counters read zero in AP-lite"""
    host = await start(dut)
    await ClockCycles(dut.clk, env.COUNTER_SWEEP_CYCLES)
    counts = {index: 2 + index for index in env.UNIT_COUNTERS}
    await host.send_events(counts)
    await ClockCycles(dut.clk, env.COUNT_LAG)
    for index in range(env.CNT_NUM):
        expected = counts.get(index, 0)
        if index in (env.CNT_AVG_BURSTS, env.CNT_AVG_ORPHANS):
            expected = 0
        assert await host.read32(env.COUNTER + 4 * index) == expected, f"counter {index}"
    dut._log.info("unit counters counted, averaging counters zero")


@cocotb.test()
async def test_lite_counter_read_in_sweep(dut):
    """A counter read in the sweep answers zero, an event in the first cycle is counted"""
    host = await start(dut)
    await counter_checks.check_read_in_sweep(host)


@cocotb.test()
async def test_lite_valids_in_reset(dut):
    """Every valid and ready is low from the moment rst_n falls, with transfers waiting"""
    host = await start(dut)
    await handshake_checks.check_valids_in_reset(host)


@cocotb.test()
async def test_lite_power_up_valids(dut):
    """Flops holding a transfer before the first reset edge drive no valid"""
    host = await start(dut)
    await handshake_checks.check_power_up_state(host)


@cocotb.test()
async def test_lite_request_hold(dut):
    """Calibration, table and window reads keep every field while a write's data arrives"""
    host = await start(dut)
    await handshake_checks.check_request_hold(host)
