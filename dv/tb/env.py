"""Top-level environment: clock, PHY, MAC, host and checks"""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from swrmodel.timebase import Timeline

from . import regs
from .host import Host, IrqMonitor
from .mac import MacPorts
from .phy import PhyDriver
from .signals import ClockReset, has, known, read


class PortWatch:
    """Checks the global port rules every cycle

    No ready output is high while reset is asserted, every control output is
    known from the first edge that samples reset low, and a MAC request holds
    its payload until it is taken.
    """

    CONTROL_OUTPUTS = ("mac_req_valid", "mac_txd_ready", "mac_rx_ready", "s_axil_awready",
                       "s_axil_wready", "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid",
                       "irq", "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready")
    READY_IN_RESET = ("mac_txd_ready", "mac_rx_ready", "s_axil_awready", "s_axil_wready",
                      "s_axil_arready", "mac_req_valid", "s_axil_bvalid", "s_axil_rvalid",
                      "m_axi_awvalid", "m_axi_wvalid")

    def __init__(self, dut, clock):
        self.dut = dut
        self.clock = clock
        self.errors = []
        self.outputs = [name for name in self.CONTROL_OUTPUTS if has(dut, name)]
        self.in_reset = [name for name in self.READY_IN_RESET if has(dut, name)]

    def start(self):
        cocotb.start_soon(self._loop())

    def _error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error(text)
        self.errors.append(text)

    async def _loop(self):
        # Outputs are checked from the first edge that samples rst_n low. The edge at which
        # rst_n is first driven low sees the reset of a gate netlist still unknown.
        seen_reset = False
        reset = False
        while True:
            await RisingEdge(self.dut.clk)
            sampled_reset = reset
            await ReadOnly()
            reset = read(self.dut.rst_n) == 0 and known(self.dut.rst_n)
            if sampled_reset:
                seen_reset = True
            if not seen_reset:
                continue
            for name in self.outputs:
                if not known(getattr(self.dut, name)):
                    self._error(f"cycle {self.clock.now()}: {name} unknown")
            if reset and self.clock.in_reset:
                for name in self.in_reset:
                    if read(getattr(self.dut, name)):
                        self._error(f"cycle {self.clock.now()}: {name} high in reset")


class Env:
    """Everything a top-level test needs, for either build"""

    def __init__(self, dut, seed=1, req_ready=1.0, event_valid=1.0, beat_probability=1.0,
                 ring_ready=1.0, axil_ready=1.0):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.full = has(dut, "m_axi_awvalid")
        self.clock = ClockReset(dut)
        self.phy = PhyDriver(dut, self.clock, beat_probability, seed)
        self.mac = MacPorts(dut, self.clock, req_ready, event_valid, seed)
        self.host = Host(dut, self.clock)
        self.irq = IrqMonitor(dut)
        self.watch = PortWatch(dut, self.clock)
        self.timeline = None
        self.clock.on_reset = self._restart_time
        if self.full and ring_ready < 1.0:
            self.host.ram.aw_channel.set_pause_generator(self._pause(ring_ready, seed + 7))
            self.host.ram.w_channel.set_pause_generator(self._pause(ring_ready, seed + 8))
            self.host.ram.b_channel.set_pause_generator(self._pause(ring_ready, seed + 9))
        if axil_ready < 1.0:
            master = self.host.axil
            channels = (master.write_if.aw_channel, master.write_if.w_channel,
                        master.write_if.b_channel, master.read_if.ar_channel,
                        master.read_if.r_channel)
            for offset, channel in enumerate(channels):
                channel.set_pause_generator(self._pause(axil_ready, seed + 20 + offset))

    def _restart_time(self, first_cycle):
        self.timeline = Timeline(first_cycle)

    def stamp(self, cycle):
        """(time, epoch) the time base shows in a cycle"""
        return self.timeline.at(cycle)

    @staticmethod
    def _pause(probability, seed):
        rng = random.Random(seed)
        while True:
            yield rng.random() >= probability

    async def start(self, reset_cycles=8):
        """Start the ports, then reset for reset_cycles edges (exactly one edge if 1)"""
        self.clock.start(start_high=reset_cycles != 1)
        self.phy.start()
        self.mac.start()
        self.irq.start()
        self.watch.start()
        if reset_cycles == 1:
            await self.clock.one_edge_reset()
        else:
            await self.clock.reset(reset_cycles)

    async def reset(self, cycles=8):
        self.mac.txd.flush()
        self.mac.rx.flush()
        self.phy.flush()
        self.host.read_index = 0
        await self.clock.reset(cycles)

    def log(self, text):
        self.dut._log.info(text)

    def check_ports(self):
        assert not self.watch.errors, f"{len(self.watch.errors)} port rule errors, first: {self.watch.errors[0]}"
        assert not self.mac.txd.violations and not self.mac.rx.violations

    async def identify(self):
        ident = await self.host.read32(regs.ID)
        build = await self.host.read32(regs.BUILD)
        assert ident == regs.ID_VALUE, f"ID reads {ident:#x}"
        return build
