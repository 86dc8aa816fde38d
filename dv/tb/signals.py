"""Clock, reset, cycle count and signal access"""

import random

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

CLOCK_NS = 2.35


def read(handle):
    """Unsigned value of a signal, with unknown bits read as 0"""
    value = handle.value
    try:
        return int(value)
    except ValueError:
        text = str(value).lower().replace("x", "0").replace("z", "0")
        return int(text, 2) if text else 0


def known(handle):
    return handle.value.is_resolvable


def read_signed(handle, bits):
    value = read(handle)
    return value - (1 << bits) if value >> (bits - 1) else value


def has(dut, name):
    try:
        getattr(dut, name)
        return True
    except AttributeError:
        return False


class ClockReset:
    """Clock, synchronous reset and a cycle counter shared by the drivers"""

    def __init__(self, dut, period_ns=CLOCK_NS):
        self.dut = dut
        self.in_reset = True
        self.reset_count = 0
        self.reset_cycle = None
        self.on_reset = None
        self.period_ps = int(round(period_ns * 1000))
        self.clock = Clock(dut.clk, period_ns, unit="ns")

    def start(self, start_high=True):
        self.clock.start(start_high=start_high)
        self.dut.rst_n.value = 0

    def now(self):
        """Index of the latest rising edge, counted from time zero"""
        return int(get_sim_time("ps")) // self.period_ps

    async def reset(self, cycles=8):
        self.in_reset = True
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        self._leave_reset(self.now())

    async def one_edge_reset(self):
        """rst_n low from time zero through exactly one rising edge

        The clock must have been started low, so that the first rising edge comes half a
        period after rst_n is driven low.
        """
        self.in_reset = True
        self.dut.rst_n.value = 0
        await RisingEdge(self.dut.clk)
        edge = self.now()

        # Release rst_n at the falling edge, because an assertion's disable reads the reset
        # as it is after the edge, and a release at the edge would let it judge the state
        # that the reset edge sampled
        await FallingEdge(self.dut.clk)
        self._leave_reset(edge)

    def _leave_reset(self, cycle):
        self.dut.rst_n.value = 1
        self.in_reset = False
        # cycle in which rst_n is first high; the next edge leaves reset
        self.reset_cycle = cycle
        if self.on_reset:
            self.on_reset(self.reset_cycle + 1)
        self.reset_count += 1

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    async def edge(self):
        await RisingEdge(self.dut.clk)

    async def sample(self):
        await RisingEdge(self.dut.clk)
        await ReadOnly()


class Pacer:
    """Random gaps for valid and ready, from a seeded generator"""

    def __init__(self, probability=1.0, seed=1):
        self.probability = probability
        self.rng = random.Random(seed)

    def go(self):
        return self.probability >= 1.0 or self.rng.random() < self.probability
