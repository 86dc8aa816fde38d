"""PHY drivers: tone stream, timing events and CFO"""

from dataclasses import dataclass, field

import cocotb
from cocotb.queue import Queue
from cocotb.triggers import Event, RisingEdge

from .signals import Pacer

TAG_SHIFT = 2
SAT_SHIFT = 10


@dataclass
class TimingEvent:
    kind: int  # 0 RX start, 1 TX start
    tag: int
    bw: int
    tone_map: int = 0
    chain_field: int = 0  # TX chain, or chain count minus one
    coarse: int = 0
    toff: int = 0
    phase: int = 0
    cycle: int = None  # cycle in which it was presented
    # place(event, cycle) may set the fields for that cycle, or returns False to wait
    place: object = field(default=None, repr=False, compare=False)


class PhyDriver:
    """Drives the three PHY ports, each from its own queue

    A timing event records the cycle in which it was presented (the cycle
    that the sampling edge ends), so a model can tell the time it was
    stamped with.
    """

    def __init__(self, dut, clock, beat_probability=1.0, seed=1):
        self.dut = dut
        self.clock = clock
        self.pacer = Pacer(beat_probability, seed)
        self.tone_queue = Queue()
        self.event_queue = Queue()
        self.cfo_queue = Queue()
        self.beats_sent = 0
        self.events = []
        self.first_beats = {}  # tag -> cycle of the latest measurement's first beat
        self._idle_all()

    def _idle_all(self):
        dut = self.dut
        dut.s_tone_tvalid.value = 0
        dut.s_tone_tdata.value = 0
        dut.s_tone_tuser.value = 0
        dut.s_tone_tlast.value = 0
        dut.phy_evt_valid.value = 0
        for name in ("kind", "tag", "bw", "map", "chain", "coarse", "toff", "phase"):
            getattr(dut, f"phy_evt_{name}").value = 0
        dut.phy_cfo_valid.value = 0
        dut.phy_cfo_tag.value = 0
        dut.phy_cfo_hz.value = 0

    def flush(self):
        """Drop everything not yet sent, releasing whoever waits on it"""
        for queue in (self.tone_queue, self.event_queue, self.cfo_queue):
            while not queue.empty():
                _, done = queue.get_nowait()
                done.set()

    def start(self):
        cocotb.start_soon(self._tone_loop())
        cocotb.start_soon(self._event_loop())
        cocotb.start_soon(self._cfo_loop())

    async def event(self, item):
        """Send one timing event and return once it was sampled"""
        done = Event()
        await self.event_queue.put((item, done))
        await done.wait()
        self.events.append(item)
        return item

    async def rx_event(self, tag, bw, tone_map, chains, coarse=0, toff=0, phase=0, place=None):
        return await self.event(TimingEvent(0, tag, bw, tone_map, chains - 1, coarse, toff, phase,
                                            place=place))

    async def tx_event(self, tag, bw, chain=0, phase=0):
        return await self.event(TimingEvent(1, tag, bw, 0, chain, 0, 0, phase))

    async def cfo(self, tag, hz):
        done = Event()
        await self.cfo_queue.put(((tag, hz), done))
        await done.wait()

    async def measurement(self, tag, channel, chains=None, last_missing=False):
        """Send the chains of one measurement, chain 0 first"""
        chains = range(channel.chains) if chains is None else chains
        done = Event()
        beats = []
        for chain in chains:
            chain_beats = channel.beats(chain)
            for index, (i, q, sat) in enumerate(chain_beats):
                last = index == len(chain_beats) - 1
                beats.append((i, q, chain, tag, sat, last))
        if last_missing and beats:
            beats = beats[:-1]
        await self.tone_queue.put((beats, done))
        await done.wait()

    async def _tone_loop(self):
        dut = self.dut
        while True:
            beats, done = await self.tone_queue.get()
            position = 0
            while position < len(beats):
                await RisingEdge(dut.clk)
                if not self.pacer.go():
                    dut.s_tone_tvalid.value = 0
                    continue
                i, q, chain, tag, sat, last = beats[position]
                if position == 0:
                    self.first_beats[tag] = self.clock.now()
                dut.s_tone_tvalid.value = 1
                dut.s_tone_tdata.value = ((q & 0xFFFF) << 16) | (i & 0xFFFF)
                dut.s_tone_tuser.value = (int(sat) << SAT_SHIFT) | (tag << TAG_SHIFT) | chain
                dut.s_tone_tlast.value = int(last)
                position += 1
                self.beats_sent += 1
            await RisingEdge(dut.clk)
            dut.s_tone_tvalid.value = 0
            dut.s_tone_tlast.value = 0
            done.set()

    async def _event_loop(self):
        dut = self.dut
        while True:
            item, done = await self.event_queue.get()
            await RisingEdge(dut.clk)

            # hold a placed event until the cycle its caller wants
            if item.place is not None:
                while not item.place(item, self.clock.now()):
                    await RisingEdge(dut.clk)
            dut.phy_evt_valid.value = 1
            dut.phy_evt_kind.value = item.kind
            dut.phy_evt_tag.value = item.tag
            dut.phy_evt_bw.value = item.bw
            dut.phy_evt_map.value = item.tone_map
            dut.phy_evt_chain.value = item.chain_field
            dut.phy_evt_coarse.value = item.coarse & 0xFFFF
            dut.phy_evt_toff.value = item.toff & 0xFFFF
            dut.phy_evt_phase.value = item.phase
            await RisingEdge(dut.clk)
            item.cycle = self.clock.now() - 1
            dut.phy_evt_valid.value = 0
            done.set()

    async def _cfo_loop(self):
        dut = self.dut
        while True:
            (tag, hz), done = await self.cfo_queue.get()
            await RisingEdge(dut.clk)
            dut.phy_cfo_valid.value = 1
            dut.phy_cfo_tag.value = tag
            dut.phy_cfo_hz.value = hz & 0xFFFFFF
            await RisingEdge(dut.clk)
            dut.phy_cfo_valid.value = 0
            done.set()
