"""MAC side: request sink, TX-done and RX event sources"""

from dataclasses import dataclass

import cocotb
from cocotb.queue import Queue
from cocotb.triggers import Event, ReadOnly, RisingEdge

from .signals import Pacer, read


@dataclass
class Request:
    session: int
    token: int
    role: int
    format: int
    fu_valid: int
    fu_token: int
    fu_t1: int
    fu_t4: int
    cycle: int = 0


@dataclass
class TxDone:
    session: int
    token: int
    tag: int
    kind: int = 0  # 0 our ranging frame, 1 our acknowledgment
    status: int = 0  # 0 acknowledged, 1 no acknowledgment, 2 failed, 3 sent


@dataclass
class RxEvent:
    session: int
    token: int
    tag: int
    kind: int = 0  # 0 response, 1 peer ranging frame, 2 report only
    fu_valid: int = 0
    fu_token: int = 0
    fu_ta: int = 0
    fu_tb: int = 0


REQUEST_FIELDS = ("session", "token", "role", "format", "fu_valid", "fu_token", "fu_t1", "fu_t4")
TXD_FIELDS = ("session", "token", "tag", "kind", "status")
RX_FIELDS = ("session", "token", "tag", "kind", "fu_valid", "fu_token", "fu_ta", "fu_tb")


class ValidReadySource:
    """Drives a valid/ready port from a queue, holding the payload until taken"""

    def __init__(self, dut, prefix, fields, clock, probability=1.0, seed=1):
        self.dut = dut
        self.prefix = prefix
        self.fields = fields
        self.clock = clock
        self.pacer = Pacer(probability, seed)
        self.queue = Queue()
        self.sent = []
        self.violations = []
        self.valid = getattr(dut, f"{prefix}_valid")
        self.ready = getattr(dut, f"{prefix}_ready")
        self.valid.value = 0
        for name in fields:
            getattr(dut, f"{prefix}_{name}").value = 0

    def start(self):
        cocotb.start_soon(self._loop())

    async def send(self, item, wait=True):
        done = Event()
        await self.queue.put((item, done))
        if wait:
            await done.wait()
        return done

    def flush(self):
        while not self.queue.empty():
            self.queue.get_nowait()

    async def _loop(self):
        await RisingEdge(self.dut.clk)
        while True:
            if self.queue.empty():
                self.valid.value = 0
                await RisingEdge(self.dut.clk)
                continue
            if not self.pacer.go():
                self.valid.value = 0
                await RisingEdge(self.dut.clk)
                continue
            item, done = self.queue.get_nowait()
            for name in self.fields:
                getattr(self.dut, f"{self.prefix}_{name}").value = int(getattr(item, name))
            self.valid.value = 1
            while True:
                await ReadOnly()
                taken = bool(read(self.ready))
                if taken and self.clock.in_reset:
                    self.violations.append(f"{self.prefix} ready during reset")
                cycle = self.clock.now() + 1
                await RisingEdge(self.dut.clk)
                if taken:
                    break
            self.sent.append((cycle, item))
            done.set()


class ValidReadySink:
    """Takes a valid/ready port with random ready, logging each transfer"""

    def __init__(self, dut, prefix, fields, factory, clock, probability=1.0, seed=1):
        self.dut = dut
        self.prefix = prefix
        self.fields = fields
        self.factory = factory
        self.clock = clock
        self.pacer = Pacer(probability, seed)
        self.queue = Queue()
        self.received = []
        self.valid = getattr(dut, f"{prefix}_valid")
        self.ready = getattr(dut, f"{prefix}_ready")
        self.ready.value = 0
        self.held = None

    def start(self):
        cocotb.start_soon(self._loop())

    async def _loop(self):
        ready = 0
        while True:
            await RisingEdge(self.dut.clk)
            ready = int(self.pacer.go())
            self.ready.value = ready
            await ReadOnly()
            if self.clock.in_reset or not read(self.valid):
                self.held = None
                continue
            values = {name: read(getattr(self.dut, f"{self.prefix}_{name}")) for name in self.fields}
            if self.held is not None and self.held != values:
                raise AssertionError(f"{self.prefix} payload changed while valid: {self.held} -> {values}")
            self.held = None if ready else values
            if ready:
                item = self.factory(**values)
                item.cycle = self.clock.now() + 1
                self.received.append(item)
                self.queue.put_nowait(item)


class MacPorts:
    """The three MAC ports of a top"""

    def __init__(self, dut, clock, req_ready=1.0, event_valid=1.0, seed=1):
        self.requests = ValidReadySink(dut, "mac_req", REQUEST_FIELDS, Request, clock,
                                       req_ready, seed)
        self.txd = ValidReadySource(dut, "mac_txd", TXD_FIELDS, clock, event_valid, seed + 1)
        self.rx = ValidReadySource(dut, "mac_rx", RX_FIELDS, clock, event_valid, seed + 2)

    def start(self):
        self.requests.start()
        self.txd.start()
        self.rx.start()
