"""Ring writer error responses, stray responses and the orderly stop (AP-full)"""

import cocotb
from cocotb.triggers import Event, ReadOnly, RisingEdge

from swrmodel import exchange as ex

from . import regs, sessions
from .exchtests import check_settled, run_responders
from .host import RECORD_BYTES
from .signals import read

STATUS_IDLE = 1 << 0
STATUS_ERROR = 1 << 1
STATUS_RUNNING = 1 << 2
RESP_NAMES = {0: "OKAY", 2: "SLVERR", 3: "DECERR"}


class RingMemory:
    """Write responses of the host memory under test control

    The memory model answers every burst in order. plan maps a burst number
    (from 0, in the order the memory takes them) to the response it gets,
    and hold delays responses while it is clear. A bus monitor counts the
    AW and B transfers and notes the cycle of every error response.
    """

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.ram = env.host.ram
        self.plan = {}
        self.delay = {}  # burst number -> (bursts in flight to wait for, cycle limit)
        self.addresses = []
        self.responses = []
        self.release = Event()
        self.release.set()
        self.aw_fires = 0
        self.b_fires = 0
        self.aw_starts = []  # cycle in which each burst's AWVALID rose
        self.error_cycles = []
        self.others_in_flight = []
        self._aw_recv = self.ram.aw_channel.recv
        self._b_send = self.ram.b_channel.send
        self.ram.aw_channel.recv = self._recv
        self.ram.b_channel.send = self._send

    def start(self):
        cocotb.start_soon(self._monitor())

    async def _recv(self):
        aw = await self._aw_recv()
        self.addresses.append(int(aw.awaddr))
        return aw

    async def _send(self, b):
        index = len(self.responses)
        await self.release.wait()
        if index in self.delay:
            in_flight, limit = self.delay[index]
            for _ in range(limit):
                if self.aw_fires - self.b_fires >= in_flight:
                    break
                await self.env.clock.cycles(1)
        b.bresp = self.plan.get(index, 0)
        if b.bresp:
            # other bursts in flight when the error response leaves
            self.others_in_flight.append(self.aw_fires - self.b_fires - 1)
        self.responses.append((self.addresses[index], int(b.bresp)))
        await self._b_send(b)

    async def stray(self, resp=0):
        """A write response with no burst in flight"""
        b = self.ram.b_channel._transaction_obj()
        b.bid = 0
        b.bresp = resp
        await self._b_send(b)

    def slot(self, address):
        host = self.env.host
        return ((address - host.ring_base) // RECORD_BYTES) % (1 << host.ring_log2)

    async def _monitor(self):
        dut = self.dut
        waiting = False
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = self.env.clock.now()
            awvalid = read(dut.m_axi_awvalid)
            if awvalid and not waiting:
                self.aw_starts.append(cycle)
            waiting = awvalid and not read(dut.m_axi_awready)
            if awvalid and read(dut.m_axi_awready):
                self.aw_fires += 1
            if read(dut.m_axi_bvalid) and read(dut.m_axi_bready):
                self.b_fires += 1
                if read(dut.m_axi_bresp):
                    self.error_cycles.append(cycle)


async def wait_status(env, mask, value, limit=20000, step=20):
    for _ in range(limit // step):
        status = await env.host.read32(regs.RING_STATUS)
        if status & mask == value:
            return status
        await env.clock.cycles(step)
    raise AssertionError(f"RING_STATUS {status:#x} did not reach {value:#x} under {mask:#x}")


async def ring_error(env, resp, fail_at):
    """One ring write answered with an error: the writer stops, then resumes on request"""
    host = env.host
    memory = RingMemory(env)
    memory.start()
    memory.plan[fail_at] = resp
    # hold the error back a little so later bursts are in flight when it arrives
    memory.delay[fail_at] = (3, 60000)
    handled = []

    async def service():
        status = await host.read32(regs.RING_STATUS)
        if not status & STATUS_ERROR:
            return
        failed = memory.slot(memory.addresses[fail_at])
        in_flight = memory.others_in_flight[0]
        env.log(f"ring error seen: RING_STATUS {status:#x}, failed slot {failed}, "
                f"{in_flight} more bursts were in flight at the error response")
        assert in_flight >= 1, "no other burst was in flight at the error response"
        assert (status >> 8) & 3 == resp, f"RING_STATUS {status:#x} records response {resp}"
        assert not status & STATUS_RUNNING, f"RING_STATUS {status:#x} running with an error"
        assert await host.read32(regs.IRQ_STATUS) & regs.IRQ_RING_ERROR, "RING_ERROR cause not set"
        assert read(env.dut.irq) == 1, "irq low with RING_ERROR set and enabled"
        assert await host.counter("HOST_RING_ERR") == 1
        assert await host.read32(regs.SPACE) == 0, "result space offered while the ring has an error"
        assert await host.read32(regs.RING_WR_INDEX) == failed, "RING_WR_INDEX left the failed slot"

        # the bursts in flight finish, and none starts after the error
        status = await wait_status(env, STATUS_IDLE, STATUS_IDLE)
        assert status & STATUS_ERROR
        late = [cycle for cycle in memory.aw_starts if cycle > memory.error_cycles[0]]
        assert not late, f"bursts started after the error response in cycles {late}"
        assert await host.read32(regs.RING_WR_INDEX) == failed, \
            "a response of a burst in flight moved RING_WR_INDEX"
        assert await host.counter("HOST_RING_ERR") == 1

        # clear the error: the writer starts again from the failed record
        restart = len(memory.addresses)
        assert await host.write(regs.RING_STATUS, STATUS_ERROR) == 0, "clearing the error refused"
        await host.write32(regs.IRQ_STATUS, regs.IRQ_RING_ERROR)
        await env.clock.cycles(1)
        assert read(env.dut.irq) == 0, "irq still high after RING_ERROR was cleared"
        for _ in range(200):
            if len(memory.addresses) > restart:
                break
            await env.clock.cycles(10)
        assert len(memory.addresses) > restart, "the writer did not start again"
        assert memory.slot(memory.addresses[restart]) == failed, \
            f"the writer restarted at slot {memory.slot(memory.addresses[restart])}, not {failed}"
        handled.append((failed, in_flight))

    await host.write32(regs.IRQ_ENABLE, regs.IRQ_RING_ERROR)
    peer, records = await run_responders(env, [1, 2, 3], exchanges=3, service=service,
                                         collect_every=300)
    assert handled, f"no {RESP_NAMES[resp]} response was seen"
    assert await host.counter("HOST_RING_ERR") == 1
    delivered = await host.counter("HOST_DELIVERED")
    assert delivered == len(records), f"{delivered} records confirmed, {len(records)} read"
    env.log(f"{RESP_NAMES[resp]} on burst {fail_at} (slot {handled[0][0]}, {handled[0][1]} in "
            f"flight): {len(records)} records, none lost or repeated")
    await check_settled(env)


async def ring_stray(env):
    """A write response with no burst in flight is ignored and counted"""
    host = env.host
    memory = RingMemory(env)
    memory.start()
    peer, records = await run_responders(env, [4], exchanges=2)
    for _ in range(100):
        if not await host.read32(regs.RES_STATUS) & 0xFFFF and memory.aw_fires == memory.b_fires:
            break
        await env.clock.cycles(20)
    assert memory.aw_fires == memory.b_fires, "bursts still in flight"
    index = await host.read32(regs.RING_WR_INDEX)
    delivered = await host.counter("HOST_DELIVERED")
    await host.write32(regs.IRQ_ENABLE, regs.IRQ_STRAY)
    await memory.stray()
    await env.clock.cycles(20)
    assert await host.counter("HOST_STRAY") == 1, "stray response not counted"
    assert await host.counter("HOST_RING_ERR") == 0
    assert await host.counter("HOST_DELIVERED") == delivered, "a stray response delivered a record"
    assert await host.read32(regs.RING_WR_INDEX) == index, "a stray response moved RING_WR_INDEX"
    assert await host.read32(regs.IRQ_STATUS) & regs.IRQ_STRAY, "STRAY cause not set"
    assert read(env.dut.irq) == 1, "irq low with STRAY set and enabled"
    status = await host.read32(regs.RING_STATUS)
    assert status & (STATUS_ERROR | STATUS_RUNNING) == STATUS_RUNNING, f"RING_STATUS {status:#x}"
    await host.write32(regs.IRQ_STATUS, regs.IRQ_STRAY)

    # the writer carries on as before
    peer.add_session(5, sessions.Session(exchanges=2))
    await sessions.responder(host, 5, exchanges=2)
    for _ in range(400):
        await env.clock.cycles(500)
        for word in await host.collect():
            peer.scoreboard.observe(word)
        if peer.scoreboard.matched >= len(records) + 2 and not peer.scoreboard.expected:
            break
    peer.scoreboard.check()
    assert await host.counter("HOST_STRAY") == 1
    await check_settled(env)


async def ring_stop(env):
    """Clearing the enable with bursts in flight: they finish, then the ring is idle"""
    host = env.host
    memory = RingMemory(env)
    memory.start()
    memory.release.clear()
    stopped = []

    async def stop():
        for _ in range(2000):
            if memory.aw_fires - memory.b_fires >= 2:
                break
            await env.clock.cycles(50)
        await host.write32(regs.RING_CTRL, 0x30)
        await env.clock.cycles(2)
        issued = memory.aw_fires
        in_flight = issued - memory.b_fires
        status = await host.read32(regs.RING_STATUS)
        env.log(f"enable cleared with {in_flight} bursts in flight, RING_STATUS {status:#x}")
        assert in_flight >= 2, f"only {in_flight} bursts in flight"
        assert status & (STATUS_IDLE | STATUS_RUNNING) == 0, \
            f"RING_STATUS {status:#x} with bursts in flight and the enable clear"
        assert not await host.read32(regs.IRQ_STATUS) & regs.IRQ_RING_IDLE

        # the bursts in flight complete, then the ring reports idle
        await host.write32(regs.IRQ_ENABLE, regs.IRQ_RING_IDLE)
        memory.release.set()
        status = await wait_status(env, STATUS_IDLE, STATUS_IDLE)
        assert status & (STATUS_ERROR | STATUS_RUNNING) == 0, f"RING_STATUS {status:#x}"
        assert memory.b_fires == issued, "a burst in flight was not answered"
        assert await host.read32(regs.IRQ_STATUS) & regs.IRQ_RING_IDLE, "RING_IDLE cause not set"
        assert read(env.dut.irq) == 1, "irq low with RING_IDLE set and enabled"
        assert await host.read32(regs.RING_WR_INDEX) == issued % (1 << host.ring_log2), \
            "RING_WR_INDEX does not count the completed bursts"
        assert await host.read32(regs.SPACE) == 0, "result space offered while the ring is stopped"

        # nothing more is written while the enable is clear
        await env.clock.cycles(6000)
        held = await host.read32(regs.RES_STATUS) & 0xFFFF
        assert memory.aw_fires == issued, "a burst started with the enable clear"
        env.log(f"ring stopped and idle after {issued} bursts, {held} records held")
        stopped.append((issued, in_flight, held))
        await host.write32(regs.IRQ_STATUS, regs.IRQ_RING_IDLE)
        await host.write32(regs.IRQ_ENABLE, 0)
        await host.write32(regs.RING_CTRL, 0x31)

    task = cocotb.start_soon(stop())
    peer, records = await run_responders(env, [6, 7, 8], exchanges=3, collect_every=300)
    await task
    assert stopped, "the ring was not stopped"
    delivered = await host.counter("HOST_DELIVERED")
    assert delivered == len(records), f"{delivered} records confirmed, {len(records)} read"
    statuses = {}
    for record in records:
        if isinstance(record, ex.Record):
            statuses[record.status_name] = statuses.get(record.status_name, 0) + 1
    env.log(f"{len(records)} records after the stop and restart: {statuses}")
    await check_settled(env)
