"""Host side: AXI4-Lite master, result FIFO or ring, interrupt"""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiRamWrite, AxiWriteBus

from . import regs
from .signals import has, read

RECORD_BYTES = 32
REC_EXCHANGE = 1
REC_SUMMARY = 2
XREC_INTEGRITY_LSB = 252
SUMMARY_INTEGRITY_LSB = 176


def record_causes(word):
    """(record type, session, token, integrity causes) of a record word"""
    rtype = word & 0xF
    session = (word >> 8) & 0xFF
    if rtype == REC_SUMMARY:
        return rtype, session, None, (word >> SUMMARY_INTEGRITY_LSB) & 0xF
    return rtype, session, (word >> 16) & 0xFF, (word >> XREC_INTEGRITY_LSB) & 0xF


class Host:
    """Register access and record collection for either top"""

    def __init__(self, dut, clock, ring_base=0x10000, ring_log2=6):
        self.dut = dut
        self.clock = clock
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        self.full = has(dut, "m_axi_awvalid")
        self.ring_base = ring_base
        self.ring_log2 = ring_log2
        self.read_index = 0
        self.ram = None
        if self.full:
            bus = AxiWriteBus.from_prefix(dut, "m_axi")
            # drop the optional signals the port lacks (IDs, user), which the
            # memory model would otherwise try to drive
            for channel in (bus.aw, bus.w, bus.b):
                for name in list(vars(channel)):
                    if getattr(channel, name) is None:
                        delattr(channel, name)
            self.ram = AxiRamWrite(bus, dut.clk, dut.rst_n, reset_active_level=False,
                                   size=1 << 24)
        self.records = []
        self.flagged = []  # record_causes() of every record collected with a cause set
        self.write_cycles = []
        self.read_cycles = []
        cocotb.start_soon(self._watch_responses())

    async def _watch_responses(self):
        """Cycle in which each register access executed (one before its response)"""
        previous_b = previous_r = 0
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            bvalid = read(self.dut.s_axil_bvalid)
            rvalid = read(self.dut.s_axil_rvalid)
            if bvalid and not previous_b:
                self.write_cycles.append(self.clock.now() - 1)
            if rvalid and not previous_r:
                self.read_cycles.append(self.clock.now() - 1)
            b_taken = bvalid and read(self.dut.s_axil_bready)
            r_taken = rvalid and read(self.dut.s_axil_rready)
            previous_b = bvalid and not b_taken
            previous_r = rvalid and not r_taken

    @property
    def last_write_cycle(self):
        return self.write_cycles[-1] if self.write_cycles else None

    async def read(self, address):
        response = await self.axil.read(address, 4)
        return int.from_bytes(response.data, "little"), int(response.resp)

    async def read32(self, address):
        value, resp = await self.read(address)
        assert resp == 0, f"read of {address:#06x} answered {resp}"
        return value

    async def write(self, address, value, strobe=0xF):
        data = int(value & 0xFFFFFFFF).to_bytes(4, "little")
        if strobe == 0xF:
            response = await self.axil.write(address, data)
        else:
            # write only the strobed bytes
            first = (strobe & -strobe).bit_length() - 1
            last = strobe.bit_length()
            response = await self.axil.write(address + first, data[first:last])
        return int(response.resp)

    async def write32(self, address, value):
        resp = await self.write(address, value)
        assert resp == 0, f"write of {address:#06x} answered {resp}"

    async def load_time(self, value, timeline=None):
        """Load the counter; the timeline learns the cycle the load lands"""
        await self.write32(regs.TB_LOAD_LO, value & 0xFFFFFFFF)
        await self.write32(regs.TB_LOAD_HI, (value >> 32) & 0xFFFF)
        if timeline is not None:
            timeline.load(self.last_write_cycle + 1, value)

    async def set_increment(self, whole_ps, fraction=0, timeline=None):
        """Commit a new increment per cycle; the timeline learns the cycle it applies"""
        await self.write32(regs.TB_INCR_FRAC, fraction & 0xFFFFFFFF)
        await self.write32(regs.TB_INCR_INT, whole_ps & 0xFFFF)
        if timeline is not None:
            timeline.set_increment(self.last_write_cycle + 1, whole_ps & 0xFFFF,
                                   fraction & 0xFFFFFFFF)

    async def trim_phase(self, picoseconds, timeline=None):
        await self.write32(regs.TB_PHASE_TRIM, picoseconds & 0xFFFFFFFF)
        if timeline is not None:
            timeline.trim(self.last_write_cycle + 1, picoseconds)

    async def counter(self, name):
        """A counter once every event so far has had time to reach it"""
        await self.clock.cycles(regs.COUNT_LAG)
        return await self.read32(regs.COUNTERS + 4 * regs.COUNTER[name])

    async def time(self):
        low = await self.read32(regs.TIME_LO)
        high = await self.read32(regs.TIME_HI)
        return ((high & 0xFFFF) << 32) | low, (high >> 28) & 0xF

    async def wait_sweep(self, limit=10000):
        """Poll STATUS until the sweep ends; returns the last cycle it read busy"""
        last_busy = None
        for _ in range(limit):
            busy = await self.read32(regs.STATUS) & 1
            if not busy:
                return last_busy
            last_busy = self.read_cycles[-1] if self.read_cycles else None
        raise AssertionError("initialization sweep did not end")

    async def start_ring(self):
        if not self.full:
            return

        # a ring already running keeps its place, because its base and size cannot change
        if await self.read32(regs.RING_CTRL) & 1:
            return
        await self.write32(regs.RING_BASE_LO, self.ring_base & 0xFFFFFFFF)
        await self.write32(regs.RING_BASE_HI, self.ring_base >> 32)
        await self.write32(regs.RING_SIZE, self.ring_log2)
        await self.write32(regs.RING_CTRL, 0x31)
        self.read_index = await self.read32(regs.RING_RD_INDEX)

    async def collect(self):
        """Read every record that has been delivered, in order"""
        found = []
        if self.full:
            write_index = await self.read32(regs.RING_WR_INDEX)
            slots = 1 << self.ring_log2
            while self.read_index != write_index:
                address = self.ring_base + RECORD_BYTES * self.read_index
                data = self.ram.read(address, RECORD_BYTES)
                found.append(int.from_bytes(data, "little"))
                self.read_index = (self.read_index + 1) % slots
            await self.write32(regs.RING_RD_INDEX, self.read_index)
        else:
            ready = (await self.read32(regs.RES_STATUS)) & 0xFFFF
            for _ in range(ready):
                words = [await self.read32(regs.RES_DATA + 4 * k) for k in range(8)]
                found.append(sum(word << (32 * k) for k, word in enumerate(words)))
        self.records.extend(found)
        for word in found:
            causes = record_causes(word)
            if causes[3]:
                self.flagged.append(causes)
        return found


class IrqMonitor:
    """Counts rising edges of irq"""

    def __init__(self, dut):
        self.dut = dut
        self.rises = 0

    def start(self):
        cocotb.start_soon(self._loop())

    async def _loop(self):
        previous = 0
        while True:
            await RisingEdge(self.dut.clk)
            value = read(self.dut.irq)
            if value and not previous:
                self.rises += 1
            previous = value
