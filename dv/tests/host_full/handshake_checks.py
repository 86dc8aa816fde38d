"""Reset and request-hold checks shared by the AP-full and AP-lite host tests"""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

import host_env as env
from host_env import make_record, value_of

# Outputs that must be low in every cycle with rst_n low
VALIDS_LITE = ("s_axil_bvalid", "s_axil_rvalid", "sess_req", "tone_req", "pulse_req", "cal_req",
               "tbl_gnt", "tbl_rvalid", "xrec_ready", "srec_ready", "xrec_done_valid")
VALIDS_FULL = VALIDS_LITE + ("m_axi_awvalid", "m_axi_wvalid")


def high_valids(dut, full):
    """Names of the handshake outputs that are high now"""
    names = VALIDS_FULL if full else VALIDS_LITE
    return [name for name in names if value_of(getattr(dut, name))]


async def enter_reset_mid_cycle(host):
    """Drop rst_n between two edges and return the outputs high before the next edge"""
    dut = host.dut
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ReadOnly()
    high = high_valids(dut, host.full)
    await Timer(100, "ps")
    return high


async def leave_reset(host, cycles=4):
    """Hold reset over a few edges, checking the outputs at each, then release it with the
    units' table requests dropped"""
    dut = host.dut
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        await ReadOnly()
        high = high_valids(dut, host.full)
        assert not high, f"{high} high after a reset edge"
    await FallingEdge(dut.clk)
    dut.tbl_req.value = 0
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)


async def check_valids_in_reset(host):
    """Responses, ring bursts, window requests and table reads waiting when rst_n falls"""
    dut = host.dut
    full = host.full

    # A ring burst waiting with AWREADY and WREADY low
    if full:
        await host.write32(env.RING_SIZE, 5)
        await host.write32(env.RING_CTRL, 0x31)
        host.ram.aw_channel.pause = True
        host.ram.w_channel.pause = True
        await host.reserve(1)
        host.xrec.send(make_record(env.REC_EXCHANGE, 4, 1, host.rng))
        await host.wait_for(lambda: value_of(dut.m_axi_awvalid) and value_of(dut.m_axi_wvalid),
                            limit=200, what="a ring burst")
        dut._log.info("ring burst waiting for AWREADY and WREADY")

    # A write response and read data waiting with BREADY and RREADY low
    host.axil.write_if.b_channel.pause = True
    host.axil.read_if.r_channel.pause = True
    # Go to the master directly, as the reset flushes these and they return no response
    write = cocotb.start_soon(host.axil.write(env.COAL_COUNT, (0x11).to_bytes(4, "little")))
    read = cocotb.start_soon(host.axil.read(env.ID, 4))
    await host.wait_for(lambda: value_of(dut.s_axil_bvalid) and value_of(dut.s_axil_rvalid),
                        limit=200, what="a waiting response")
    dut._log.info("write response and read data waiting")

    # Units ask the table throughout the reset
    dut.tbl_req.value = 0b1111
    dut.tbl_index.value = 0
    high = await enter_reset_mid_cycle(host)
    assert not high, f"{high} high in the first cycle with rst_n low"
    dut._log.info("every valid and ready low as soon as rst_n fell")
    write.cancel()
    read.cancel()
    host.xrec.clear()
    await leave_reset(host)
    host.axil.write_if.b_channel.pause = False
    host.axil.read_if.r_channel.pause = False
    if full:
        host.ram.aw_channel.pause = False
        host.ram.w_channel.pause = False

    # A window read waiting for the unit, then the TX calibration read waiting for its row
    host.tone.max_delay = 200
    read = cocotb.start_soon(host.axil.read(env.WIN_TONE + 12, 4))
    await host.wait_for(lambda: value_of(dut.tone_req), limit=200, what="a window request")
    high = await enter_reset_mid_cycle(host)
    assert not high, f"{high} high in the first cycle with rst_n low, window waiting"
    read.cancel()
    host.tone.max_delay = 6
    await leave_reset(host)

    dut.cal_busy.value = 1
    await ClockCycles(dut.clk, env.TBL_CLEAR_CYCLES)
    read = cocotb.start_soon(host.axil.read(env.TX_CAL + 8, 4))
    await host.wait_for(lambda: value_of(dut.cal_req), limit=200, what="a calibration request")
    high = await enter_reset_mid_cycle(host)
    assert not high, f"{high} high in the first cycle with rst_n low, calibration waiting"
    read.cancel()
    dut.cal_busy.value = 0
    await leave_reset(host)
    dut._log.info("window and calibration requests dropped with rst_n")

    # The block works in the first cycles after reset
    assert await host.read32(env.ID) == 0x53575246
    assert await host.read32(env.COAL_COUNT) == 8, "a write from before the reset took effect"
    if full:
        assert await host.read32(env.RING_CTRL) & 1 == 0, "ring enabled after reset"


async def check_power_up_state(host):
    """State flops that hold a transfer before the first reset edge drive nothing"""
    dut = host.dut
    hostunit = dut.u_host
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.tbl_req.value = 0b1111

    # Stand in for the flops' power-up values: responses, a window request, grants, a burst
    hostunit.b_valid_q.value = 1
    hostunit.r_valid_q.value = 1
    hostunit.win_state_q.value = 2
    hostunit.u_table.gnt_q.value = 0b11111
    if host.full:
        hostunit.g_ring.u_ring.awvalid_q.value = 1
        hostunit.g_ring.u_ring.beat_state_q.value = 2
    await ReadOnly()
    high = high_valids(dut, host.full)
    assert not high, f"{high} high from power-up state with rst_n low"
    await leave_reset(host)
    assert await host.read32(env.ID) == 0x53575246
    dut._log.info("power-up state drives no valid while rst_n is low")


class HoldMonitor:
    """Every cycle, a request that was not acknowledged must still be there, unchanged"""

    def __init__(self, dut, ports):
        self.dut = dut
        self.ports = ports
        self.violations = []
        self.waits = {name: 0 for name in ports}
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        previous = {}
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if not value_of(self.dut.rst_n):
                previous = {}
                continue
            current = {}
            for name, (req, ack, fields) in self.ports.items():
                current[name] = (value_of(req), value_of(ack),
                                 tuple(value_of(field) for field in fields))
                if name not in previous:
                    continue
                was_req, was_ack, was_fields = previous[name]
                if was_req and not was_ack:
                    self.waits[name] += 1
                    now_req, _, now_fields = current[name]
                    if not now_req or now_fields != was_fields:
                        self.violations.append((name, was_fields, now_req, now_fields))
            previous = current

    def stop(self):
        self.task.cancel()


async def toggle_cal_busy(dut):
    """Hold off the calibration rows one cycle in three. A hold every other cycle would
    refuse every write in the cycle after its read, so no write would ever complete."""
    while True:
        dut.cal_busy.value = 1
        await RisingEdge(dut.clk)
        dut.cal_busy.value = 0
        await ClockCycles(dut.clk, 2)


async def check_request_hold(host):
    """Reads of TX_CAL, RX_CAL and a window with a write's W beat arriving while they wait"""
    dut = host.dut
    table = dut.u_host.u_table
    monitor = HoldMonitor(dut, {
        "TX_CAL": (dut.cal_req, dut.cal_ack,
                   (dut.cal_write, dut.cal_index, dut.cal_wdata, dut.cal_wstrb)),
        "RX_CAL": (table.host_req, table.host_ack,
                   (table.host_write, table.host_index, table.host_wdata, table.host_wmask)),
        "tone": (dut.tone_req, dut.tone_ack, (dut.tone_op, dut.tone_addr, dut.tone_wdata)),
    })
    await ClockCycles(dut.clk, env.TBL_CLEAR_CYCLES)
    rng = host.rng

    # TX_CAL: a read, then 1 to 4 cycles later a write of the same entry
    busy = cocotb.start_soon(toggle_cal_busy(dut))
    for delay in range(1, 5):
        entry = delay + 2
        old = rng.getrandbits(16)
        await host.write32(env.TX_CAL + 4 * entry, old)
        new = rng.getrandbits(32)
        read = cocotb.start_soon(host.read(env.TX_CAL + 4 * entry))
        await ClockCycles(dut.clk, delay)
        write = cocotb.start_soon(host.write(env.TX_CAL + 4 * entry, new, strobe=0x1))
        value, resp = await read
        assert resp == env.OKAY and value == old, f"TX_CAL {entry} read {value:#x}, old {old:#x}"
        assert await write == env.OKAY
        expected = (old & 0xFF00) | (new & 0xFF)
        assert await host.read32(env.TX_CAL + 4 * entry) == expected
    busy.cancel()
    dut.cal_busy.value = 0
    dut._log.info("TX_CAL reads met writes 1 to 4 cycles later")

    # TX_CAL: a read held off for many cycles while the write's W beat arrives
    dut.cal_busy.value = 1
    read = cocotb.start_soon(host.read(env.TX_CAL + 4))
    await host.wait_for(lambda: value_of(dut.cal_req), limit=100, what="a calibration read")
    write = cocotb.start_soon(host.write(env.TX_CAL + 4, 0xA5C3, strobe=0x3))
    await ClockCycles(dut.clk, 20)
    dut.cal_busy.value = 0
    value, resp = await read
    assert resp == env.OKAY and value == 0, f"TX_CAL 1 read {value:#x}"
    assert await write == env.OKAY
    assert await host.read32(env.TX_CAL + 4) == 0xA5C3

    # RX_CAL: a register read waiting while the admission keeps the table busy
    await host.write32(env.RX_CAL + 4 * 5, 0x1357)
    dut.tbl_req.value = 0b0001
    dut.tbl_index.value = 2
    read = cocotb.start_soon(host.read(env.RX_CAL + 4 * 5))
    await host.wait_for(lambda: value_of(table.host_req), limit=100, what="a table read")
    write = cocotb.start_soon(host.write(env.RX_CAL + 4 * 5, 0xFFFF_2468, strobe=0x2))
    await ClockCycles(dut.clk, 20)
    dut.tbl_req.value = 0
    value, resp = await read
    assert resp == env.OKAY and value == 0x1357, f"RX_CAL 5 read {value:#x}"
    assert await write == env.OKAY
    assert await host.read32(env.RX_CAL + 4 * 5) == 0x2457

    # A tone window read waiting for the unit while a write's W beat arrives
    host.tone.max_delay = 30
    await host.write32(env.WIN_TONE + 4 * 9, 0x600D)
    for _ in range(4):
        read = cocotb.start_soon(host.read(env.WIN_TONE + 4 * 9))
        await host.wait_for(lambda: value_of(dut.tone_req), limit=100, what="a window read")
        write = cocotb.start_soon(host.write(env.WIN_TONE + 4 * 10, rng.getrandbits(32)))
        value, resp = await read
        assert resp == env.OKAY and value == 0x600D
        assert await write == env.OKAY
    host.tone.max_delay = 6

    await ClockCycles(dut.clk, 2)
    monitor.stop()
    dut._log.info("cycles waited per request: %s", monitor.waits)
    assert all(monitor.waits.values()), f"a request never waited: {monitor.waits}"
    assert not monitor.violations, \
        f"request changed before its acknowledgment: {monitor.violations[:4]}"
    dut._log.info("every waiting request held its fields")
