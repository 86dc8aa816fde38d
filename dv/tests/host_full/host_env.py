"""Stand-ins and drivers around the host interface wrapper"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, ReadWrite, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiRamWrite, AxiWriteBus

# Register map of the specification
ID = 0x0000
VERSION = 0x0004
VERSION_VALUE = 0x00010002
BUILD = 0x0008
CTRL = 0x000C
STATUS = 0x0010
SPACE = 0x0014
RESERVED = 0x0018
TIME_LO = 0x0020
TIME_HI = 0x0024
IRQ_STATUS = 0x0030
IRQ_ENABLE = 0x0034
COAL_COUNT = 0x0040
COAL_TIME = 0x0044
DROP_THRESH = 0x0048
TB_INCR_FRAC = 0x0100
TB_INCR_INT = 0x0104
TB_RATE_TRIM = 0x0108
TB_PHASE_TRIM = 0x010C
TB_LOAD_LO = 0x0110
TB_LOAD_HI = 0x0114
TX_CAL = 0x0200
RX_CAL = 0x0240
INGEST_CTRL = 0x0300
MAP_CTRL = 0x0380
MAP_SIZE = 0x0384
CIR_TAIL = 0x0400
DET_NOISE_K = 0x0404
DET_PEAK_F = 0x0408
DET_WINDOW = 0x040C
DET_MIN_SNR = 0x0410
REFINE_CTRL = 0x0420
INTEG_CTRL = 0x0440
INTEG_LEAD = 0x0444
INTEG_SPREAD = 0x0448
INTEG_PREPATH = 0x044C
INTEG_PREPATH_K = 0x0450
INTEG_RTT_FLOOR = 0x0454
XCHG_TICK = 0x0480
XCHG_TIMEOUT = 0x0484
XCHG_REPORT_TIMEOUT = 0x0488
AVG_TRIM = 0x0490
AVG_CARRIER_RECIP = 0x0494
COUNTER = 0x0500
RES_STATUS = 0x0600
RING_CTRL = 0x0610
RING_STATUS = 0x0614
RING_BASE_LO = 0x0618
RING_BASE_HI = 0x061C
RING_SIZE = 0x0620
RING_WR_INDEX = 0x0624
RING_RD_INDEX = 0x0628
RES_DATA = 0x0640
WIN_TONE = 0x2000
WIN_PULSE = 0x3000
WIN_SESSION = 0x4000
WIN_ACTION = 0x6000

IRQ_RECORDS = 1 << 0
IRQ_RING_ERROR = 1 << 1
IRQ_DROP = 1 << 2
IRQ_STRAY = 1 << 3
IRQ_SWEEP_DONE = 1 << 4
IRQ_RING_IDLE = 1 << 5
IRQ_INTEGRITY = 1 << 6
IRQ_ALL = 0x7F

CNT_DROP_FIRST = 0
CNT_DROP_NUM = 7
CNT_FTAB_ORPHAN = 11
CNT_INGEST_MARK_LOST = 12
CNT_MATCH_FIRST = 13
CNT_MATCH_LAST = 18
CNT_AVG_BURSTS = 19
CNT_AVG_ORPHANS = 20
CNT_HOST_EXCHANGES = 24
CNT_HOST_SUMMARIES = 25
CNT_HOST_DELIVERED = 26
CNT_HOST_RING_ERR = 27
CNT_HOST_STRAY = 28
CNT_INTEG_LEAD = 32
CNT_INTEG_SPREAD = 33
CNT_INTEG_PREPATH = 34
CNT_INTEG_RTT_FLOOR = 35
CNT_NUM = 36
INTEG_COUNTERS = (CNT_INTEG_LEAD, CNT_INTEG_SPREAD, CNT_INTEG_PREPATH, CNT_INTEG_RTT_FLOOR)

# A read that executes this many cycles after an event includes it, and a read in this
# cycle after reset or later includes every event of the sweep
COUNT_LAG = 48
COUNT_FIRST_CYCLE = 78
COUNTER_SWEEP_CYCLES = 32
MATCH_COUNT_MAX = 0xFFFF

# Unit counters with a row in the counter file, and their bits on the wrapper's unit_events
# input (time base, ingest, matcher, averaging from the top). Two bits count two events.
UNIT_EVENT_BITS = {index: (10 + index,) for index in range(CNT_DROP_NUM)}
UNIT_EVENT_BITS.update({7: (22,), 8: (21,), 9: (20,), 10: (19,), 11: (18, 17), 12: (8, 9)})
UNIT_EVENT_BITS.update({13 + field: (7 - field,) for field in range(6)})
UNIT_EVENT_BITS.update({19: (1,), 20: (0,)})
UNIT_COUNTERS = tuple(sorted(UNIT_EVENT_BITS))
# Least cycles between events of the sources slower than one a cycle: results (7, 8), timing
# events (9, 10) and accepted summaries (19)
EVENT_PERIOD = {7: 16, 8: 16, 9: 2, 10: 2, 19: 6}
COUNTER_INDICES = UNIT_COUNTERS + tuple(range(24, 29)) + tuple(range(32, 36))


def counter_row(index):
    """Row of a counter index in the counter file, None for an index without a counter"""
    if index <= 20:
        return index
    if 24 <= index <= 28:
        return index - 3
    if 32 <= index <= 35:
        return index - 6
    return None

OKAY = 0
SLVERR = 2

WIN_READ = 0
WIN_WRITE = 1
WIN_ACTION_OP = 2

REC_EXCHANGE = 1
REC_SUMMARY = 2

# Plain registers: offset, writable mask, reset value
PLAIN = {
    CTRL: (0x7, 0x3),
    IRQ_ENABLE: (IRQ_ALL, 0),
    COAL_COUNT: (0xFF, 8),
    COAL_TIME: (0xFFFFFF, 42500),
    DROP_THRESH: (0xFFFFFFFF, 1),
    TB_INCR_FRAC: (0xFFFFFFFF, 0xF0F0F0F1),
    TB_RATE_TRIM: (0xFFFFFFFF, 0),
    TB_LOAD_LO: (0xFFFFFFFF, 0),
    INGEST_CTRL: (0xFFFF, 4096),
    CIR_TAIL: (0x000F07FF, 0x80200),
    DET_NOISE_K: (0xFFFF, 4096),
    DET_PEAK_F: (0xFFFF, 8231),
    DET_WINDOW: (0x07FF07FF, 0x00400040),
    DET_MIN_SNR: (0xFF, 48),
    REFINE_CTRL: (0xFFFF00FF, 0x08180008),
    XCHG_TICK: (0xFFFFF, 42500),
    XCHG_TIMEOUT: (0xFFFFFF, 4250000),
    XCHG_REPORT_TIMEOUT: (0xFFFFFF, 0xFFFFFF),
    AVG_TRIM: (0xFF, 32),
    AVG_CARRIER_RECIP: (0xFFFFFFFF, 0),
    INTEG_CTRL: (0xF, 0xF),
    INTEG_LEAD: (0x7FF, 24),
    INTEG_SPREAD: (0xFFFFF, 250000),
    INTEG_PREPATH: (0x07FF07FF, (8 << 16) | 64),
    INTEG_PREPATH_K: (0xFFFF, 0x8000),
    INTEG_RTT_FLOOR: (0xFFFFFFFF, 0),
}
# AP-lite has no RTT floor: its enable and threshold read zero and ignore writes
INTEG_LITE = {
    INTEG_CTRL: (0x7, 0x7),
    INTEG_LEAD: PLAIN[INTEG_LEAD],
    INTEG_SPREAD: PLAIN[INTEG_SPREAD],
    INTEG_PREPATH: PLAIN[INTEG_PREPATH],
    INTEG_PREPATH_K: PLAIN[INTEG_PREPATH_K],
    INTEG_RTT_FLOOR: (0, 0),
}
for _entry in range(16):
    PLAIN[TX_CAL + 4 * _entry] = (0xFFFF, 0)
    PLAIN[RX_CAL + 4 * _entry] = (0xFFFF, 0)
for _map in range(8):
    PLAIN[MAP_CTRL + 8 * _map] = (0x1FFF00F1, 0)
    PLAIN[MAP_SIZE + 8 * _map] = (0x07FF0FFF, 0)
RING_PLAIN = {
    RING_CTRL: (0x7F1, 0x30),
    RING_BASE_LO: (0xFFFFFFFF, 0),
    RING_BASE_HI: (0xFFFFFFFF, 0),
    RING_RD_INDEX: (0xFFFF, 0),
}


def seed():
    """The run's random seed"""
    return getattr(cocotb, "RANDOM_SEED", None) or getattr(cocotb, "random_seed", 1)


def value_of(signal):
    value = signal.value
    if hasattr(value, "to_unsigned"):
        return value.to_unsigned()
    return int(value)


def make_record(rtype, session, token, rng):
    """A random 256-bit record with its type, session and token fields set"""
    word = rng.getrandbits(256)
    word &= ~0xFFFFFF
    return word | rtype | (rng.getrandbits(4) << 4) | (session << 8) | (token << 16)


# Integrity causes of an exchange record (bits 255:252) and of a summary (bits 179:176)
XREC_INTEGRITY_LSB = 252
SREC_INTEGRITY_LSB = 176


def with_causes(record, causes, lsb=XREC_INTEGRITY_LSB):
    """The record with its 4-bit integrity field replaced"""
    return record & ~(0xF << lsb) | (causes & 0xF) << lsb


def causes_of(record):
    """Integrity causes of an exchange record"""
    return record >> XREC_INTEGRITY_LSB & 0xF


# Detector configuration fields, lowest first, as (name, width)
DET_FIELDS = (
    ("prepath_k", 16), ("prepath_guard", 11), ("prepath_span", 11), ("spread_ps", 20),
    ("lead_span", 11), ("prepath_en", 1), ("spread_en", 1), ("lead_en", 1), ("min_snr", 8),
    ("precursor", 11), ("window", 11), ("peak_f", 16), ("noise_k", 16))


def det_fields(value):
    """Split the detector configuration into its fields"""
    fields = {}
    for name, width in DET_FIELDS:
        fields[name] = value & ((1 << width) - 1)
        value >>= width
    return fields


def integ_fields(ctrl, lead, spread, prepath, prepath_k):
    """Detector fields that the integrity registers drive"""
    return {
        "lead_en": ctrl & 1, "spread_en": ctrl >> 1 & 1, "prepath_en": ctrl >> 2 & 1,
        "lead_span": lead & 0x7FF, "spread_ps": spread & 0xFFFFF,
        "prepath_span": prepath & 0x7FF, "prepath_guard": prepath >> 16 & 0x7FF,
        "prepath_k": prepath_k & 0xFFFF,
    }


class WindowUnit:
    """Unit side of one table window: memory, random acknowledgment delay"""

    def __init__(self, dut, prefix, max_delay=6, seed=0):
        self.dut = dut
        self.req = getattr(dut, f"{prefix}_req")
        self.op = getattr(dut, f"{prefix}_op")
        self.addr = getattr(dut, f"{prefix}_addr")
        self.wdata = getattr(dut, f"{prefix}_wdata")
        self.ack = getattr(dut, f"{prefix}_ack")
        self.rdata = getattr(dut, f"{prefix}_rdata")
        self.err = getattr(dut, f"{prefix}_err")
        self.max_delay = max_delay
        self.rng = random.Random(seed)
        self.memory = {}
        self.log = []
        self.refuse = set()
        self.ack.value = 0
        self.rdata.value = 0
        self.err.value = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.ack.value = 0
            self.err.value = 0
            await ReadOnly()
            if not value_of(self.dut.rst_n) or not value_of(self.req):
                continue
            operation = value_of(self.op)
            address = value_of(self.addr)
            data = value_of(self.wdata)
            # the unit serves its own traffic first
            for _ in range(self.rng.randint(0, self.max_delay)):
                await RisingEdge(self.dut.clk)
            await RisingEdge(self.dut.clk)
            self.log.append((operation, address, data))
            refused = (operation, address) in self.refuse
            if operation == WIN_WRITE and not refused:
                self.memory[address] = data
            self.rdata.value = self.memory.get(address, 0) if operation == WIN_READ else 0
            self.err.value = int(refused)
            self.ack.value = 1


class RecordSource:
    """One record port, valid/ready with random gaps"""

    def __init__(self, dut, prefix, seed=0, max_gap=4):
        self.dut = dut
        self.valid = getattr(dut, f"{prefix}_valid")
        self.ready = getattr(dut, f"{prefix}_ready")
        self.data = getattr(dut, f"{prefix}_data")
        self.rng = random.Random(seed)
        self.max_gap = max_gap
        self.queue = []
        self.valid.value = 0
        self.data.value = 0
        self.task = cocotb.start_soon(self._run())

    def send(self, record):
        self.queue.append(record)

    def idle(self):
        return not self.queue and not value_of(self.valid)

    async def _run(self):
        while True:
            await RisingEdge(self.dut.clk)
            if value_of(self.valid) and value_of(self.ready) and value_of(self.dut.rst_n):
                self.valid.value = 0
                self.queue.pop(0)
                for _ in range(self.rng.randint(0, self.max_gap)):
                    await RisingEdge(self.dut.clk)
            if self.queue and not value_of(self.valid):
                self.data.value = self.queue[0]
                self.valid.value = 1

    def clear(self):
        self.queue.clear()
        self.valid.value = 0


class HostEnv:
    """Clock, reset, register master, stand-ins and monitors"""

    def __init__(self, dut, seed=1, full=True):
        self.dut = dut
        self.full = full
        self.rng = random.Random(seed)
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        self.ram = None
        if full:
            self.ram = AxiRamWrite(AxiWriteBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n,
                                   reset_active_level=False, size=1 << 20)
        self.tone = WindowUnit(dut, "tone", seed=seed + 1)
        self.pulse = WindowUnit(dut, "pulse", seed=seed + 2)
        self.sess = WindowUnit(dut, "sess", seed=seed + 3)
        self.xrec = RecordSource(dut, "xrec", seed=seed + 4)
        self.srec = RecordSource(dut, "srec", seed=seed + 5)
        self.accepted = []
        self.acceptances = []
        self.done = []
        self.delivered = []
        self.cycle = 0
        self.time_base = 0
        self.time_step = 0
        self.time_seen = {}
        dut.rst_n.value = 0
        dut.sweep_busy.value = 0
        dut.cal_busy.value = 0
        dut.time_now.value = 0
        dut.time_epoch.value = 0
        dut.unit_events.value = 0
        dut.reserve_valid.value = 0
        dut.reserve_count.value = 0
        dut.unreserve_valid.value = 0
        dut.unreserve_count.value = 0
        dut.tbl_req.value = 0
        dut.tbl_index.value = 0
        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._time())

    async def reset(self, cycles=5):
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    async def _monitor(self):
        """Record the acceptance order and the exchange-ended pulses"""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if not value_of(dut.rst_n):
                continue
            if value_of(dut.xrec_valid) and value_of(dut.xrec_ready):
                self.accepted.append(value_of(dut.xrec_data))
                self.acceptances.append((self.cycle, REC_EXCHANGE, self.accepted[-1]))
            if value_of(dut.srec_valid) and value_of(dut.srec_ready):
                self.accepted.append(value_of(dut.srec_data))
                self.acceptances.append((self.cycle, REC_SUMMARY, self.accepted[-1]))
            if value_of(dut.u_host.delivered):
                self.delivered.append(self.cycle)
            if value_of(dut.xrec_done_valid):
                self.done.append((value_of(dut.xrec_done_session), value_of(dut.xrec_done_token)))

    async def _time(self):
        """Drive the time base's current time and remember each value"""
        while True:
            await RisingEdge(self.dut.clk)
            self.time_base = (self.time_base + self.time_step) % (1 << 48)
            self.dut.time_now.value = self.time_base
            self.time_seen[self.time_base] = True

    async def read(self, address):
        response = await self.axil.read(address, 4)
        return int.from_bytes(response.data, "little"), int(response.resp)

    async def read32(self, address):
        value, resp = await self.read(address)
        assert resp == OKAY, f"read of {address:#06x} answered {resp}"
        return value

    async def write(self, address, value, strobe=0xF):
        data = int(value & 0xFFFFFFFF).to_bytes(4, "little")
        if strobe == 0xF:
            response = await self.axil.write(address, data)
        else:
            first = (strobe & -strobe).bit_length() - 1
            last = strobe.bit_length()
            response = await self.axil.write(address + first, data[first:last])
        return int(response.resp)

    async def write32(self, address, value):
        resp = await self.write(address, value)
        assert resp == OKAY, f"write of {address:#06x} answered {resp}"

    async def reserve(self, count, limit=100000):
        """Reserve result space the way the scheduler does, in a cycle that offers it"""
        dut = self.dut
        for _ in range(limit):
            await RisingEdge(dut.clk)
            await ReadWrite()
            if value_of(dut.rst_n) and value_of(dut.space) >= count:
                break
        else:
            raise AssertionError(f"no space for {count} records")
        dut.reserve_valid.value = 1
        dut.reserve_count.value = count
        await RisingEdge(dut.clk)
        dut.reserve_valid.value = 0
        dut.reserve_count.value = 0

    def host_counter(self, index):
        """A counter as a read executing in this cycle would return it: the file row, or the
        row being written in this cycle"""
        counters = self.dut.u_host.u_regs.u_counters
        row = counter_row(index)
        if row is None or value_of(counters.sweep_q):
            return 0
        if value_of(counters.file_we) and value_of(counters.file_waddr) == row:
            return value_of(counters.file_wdata)
        # The file is wider than a counter, and the bits above 31 are never written
        return int(str(counter_tile(self.dut).mem[row].value)[-32:], 2)

    async def wait_for(self, condition, limit=20000, what="condition"):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"timed out waiting for {what}")

    async def send_events(self, counts):
        """Pulse unit counter events, each as fast as its source can, until every count is
        sent"""
        left = dict(counts)
        cycles = 0
        while any(left.values()):
            vector = 0
            for index, count in left.items():
                if cycles % EVENT_PERIOD.get(index, 1):
                    continue
                bits = UNIT_EVENT_BITS[index][:count]
                for bit in bits:
                    vector |= 1 << bit
                left[index] = count - len(bits)
            self.dut.unit_events.value = vector
            await RisingEdge(self.dut.clk)
            cycles += 1
        self.dut.unit_events.value = 0
        return cycles


def counter_tile(dut):
    """The register file model that holds the counters"""
    return dut.u_host.u_regs.u_counters.u_file.g_macro.g_row[0].g_col[0].g_32x46.u_tile


# Calibration and tone-map table: RX calibration entries, then one descriptor per map
TBL_MAP_BASE = 16
TBL_ENTRIES = 24
TBL_CLEAR_CYCLES = 24
TBL_PORTS = ("admission", "arrival time", "detector", "refinement")


def map_word(ctrl, size):
    """Table word of a tone map from its MAP_CTRL and MAP_SIZE values"""
    valid = ctrl & 1
    log2n = (ctrl >> 4) & 0xF
    base = (ctrl >> 16) & 0x1FFF
    tones = size & 0xFFF
    taper = (size >> 16) & 0x7FF
    return (valid << 40) | (log2n << 36) | (base << 23) | (tones << 11) | taper


async def table_reads(dut, requests, limit=200):
    """Hold each (port, entry) request until granted and take the word that follows.

    Returns {port: (grant cycle, entry word)} with cycles counted from the call.
    """
    pending = dict(requests)
    granted = {}
    results = {}
    for cycle in range(limit):
        if not pending and not granted:
            break
        request = 0
        index = 0
        for port, entry in pending.items():
            request |= 1 << port
            index |= entry << (5 * port)
        dut.tbl_req.value = request
        dut.tbl_index.value = index
        await ReadOnly()
        grant = value_of(dut.tbl_gnt)
        rvalid = value_of(dut.tbl_rvalid)
        rdata = value_of(dut.tbl_rdata)
        assert grant & ~request == 0, f"grant {grant:#x} without a request {request:#x}"
        assert bin(grant).count("1") <= 1, f"two grants in one cycle {grant:#x}"
        assert rvalid == sum(1 << port for port in granted), \
            f"read data valid {rvalid:#x} one cycle after grants {sorted(granted)}"
        for port, grant_cycle in granted.items():
            results[port] = (grant_cycle, (rdata >> (46 * port)) & ((1 << 46) - 1))
        granted = {}
        for port in list(pending):
            if grant >> port & 1:
                granted[port] = cycle
                del pending[port]
        await RisingEdge(dut.clk)
    else:
        raise AssertionError(f"table reads still waiting: {pending}")
    dut.tbl_req.value = 0
    dut.tbl_index.value = 0
    return results
