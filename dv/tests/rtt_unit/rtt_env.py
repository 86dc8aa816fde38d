"""Scheduler, matcher and host stand-ins around the averaging unit."""
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from swrmodel import pkg

SUMMARY = pkg.struct("summary_rec_t")
OUT_NEXT, OUT_RETRY, OUT_BURST_END = 0, 1, 2
MASK48 = (1 << 48) - 1

PULSE_DEFAULTS = {
    "claim_valid": 0, "free_valid": 0, "free_slot": 0,
    "open_valid": 0, "open_session": 0, "open_gen": 0, "open_role": 0, "open_retry": 0,
    "open_burst_seq": 0, "open_exchanges": 0, "open_avg_slot": 0,
    "out_valid": 0, "out_ready": 0, "out_session": 0, "out_gen": 0, "out_kind": 0,
    "abort_valid": 0, "abort_ready": 0, "abort_session": 0,
    "credit_valid": 0, "credit_count": 0,
}


class Exchange:
    def __init__(self, session, slot, t1=0, t2=0, t3=0, t4=0, cfo=0, stamps_valid=1, integrity=0):
        self.session = session
        self.slot = slot
        self.t = [t & MASK48 for t in (t1, t2, t3, t4)]
        self.cfo = cfo
        self.stamps_valid = stamps_valid
        self.integrity = integrity
        self.taken_cycle = None
        self.answer_cycle = None
        self.flag = None


class RttEnv:
    """Drives inputs at the falling edge and samples transfers before the rising edge."""

    def __init__(self, dut, seed=1, sum_ready_prob=1.0):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed)
        self.sum_ready_prob = sum_ready_prob
        self.cycle = 0
        self.pulses = deque()
        self.pulse_results = {}
        self.exchanges = deque()
        self.taken = []
        self.unanswered = deque()
        self.answer_errors = []
        self.summaries = []
        self.in_reset = True
        self.reset_left = 0
        self.trim_frac = 0
        self.recip = 0
        self.floor_en = 0
        self.floor = 0

    async def start(self, trim_frac=0, recip=0, floor_en=0, floor=0):
        self.trim_frac = trim_frac
        self.recip = recip
        dut = self.dut
        self._apply_idle()
        dut.rst_n.value = 0
        dut.trim_frac.value = trim_frac
        dut.carrier_recip.value = recip
        self.set_config(floor_en=floor_en, floor=floor)
        Clock(dut.clk, 10, unit="ns").start()
        self.reset_left = 4
        self._loop_task = cocotb.start_soon(self._loop())
        await self.wait_for(lambda: not self.in_reset and self.reset_left == 0, 100, "reset")

    def _apply_idle(self):
        dut = self.dut
        for name, value in PULSE_DEFAULTS.items():
            getattr(dut, name).value = value
        dut.xin_valid.value = 0
        dut.xin_session.value = 0
        dut.xin_slot.value = 0
        dut.xin_stamps_valid.value = 0
        for name in ("xin_t1", "xin_t2", "xin_t3", "xin_t4", "xin_cfo", "xin_integrity"):
            getattr(dut, name).value = 0
        dut.sum_ready.value = 0

    def set_config(self, trim_frac=None, recip=None, floor_en=None, floor=None):
        if trim_frac is not None:
            self.trim_frac = trim_frac
            self.dut.trim_frac.value = trim_frac
        if recip is not None:
            self.recip = recip
            self.dut.carrier_recip.value = recip
        if floor_en is not None:
            self.floor_en = floor_en
            self.dut.floor_en.value = floor_en
        if floor is not None:
            self.floor = floor
            self.dut.floor_ps.value = floor & 0xFFFFFFFF

    async def reset(self, cycles=3):
        """Hold reset for a few cycles; queued exchanges are dropped, queued pulses kept"""
        self.reset_left = cycles
        self.exchanges.clear()
        await self.wait_for(lambda: self.in_reset, 100, "reset start")
        await self.wait_for(lambda: not self.in_reset, 100, "reset end")

    async def _loop(self):
        dut = self.dut
        xin_shown = None
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.reset_left > 0:
                self.reset_left -= 1
                self.in_reset = True
                dut.rst_n.value = 0
                self._apply_idle()
                self.unanswered.clear()
                continue
            if self.in_reset:
                dut.rst_n.value = 1
                self.in_reset = False
                self.log.info("reset released at cycle %d", self.cycle)
            fields = dict(PULSE_DEFAULTS)
            pulse = None
            if self.pulses:
                pulse = self.pulses.popleft()
                fields.update(pulse[1])
            for name, value in fields.items():
                getattr(dut, name).value = value

            # Exchange at the head of the queue
            xin_shown = self.exchanges[0] if self.exchanges else None
            if xin_shown is not None:
                ex = xin_shown
                dut.xin_valid.value = 1
                dut.xin_session.value = ex.session
                dut.xin_slot.value = ex.slot
                dut.xin_stamps_valid.value = ex.stamps_valid
                dut.xin_t1.value = ex.t[0]
                dut.xin_t2.value = ex.t[1]
                dut.xin_t3.value = ex.t[2]
                dut.xin_t4.value = ex.t[3]
                dut.xin_cfo.value = ex.cfo & 0xFFFFFF
                dut.xin_integrity.value = ex.integrity
            else:
                dut.xin_valid.value = 0

            ready = 1 if self.rng.random() < self.sum_ready_prob else 0
            dut.sum_ready.value = ready

            await ReadOnly()

            # Floor answers belong to earlier transfers, oldest first
            floor_valid = int(dut.floor_valid.value)
            floor_flag = int(dut.floor_flag.value)
            if floor_flag and not floor_valid:
                self.answer_errors.append(f"floor_flag without floor_valid at cycle {self.cycle}")
            if floor_valid:
                if self.unanswered:
                    answered = self.unanswered.popleft()
                    answered.answer_cycle = self.cycle
                    answered.flag = floor_flag
                else:
                    self.answer_errors.append(f"floor answer with none owed at cycle {self.cycle}")
            if xin_shown is not None and int(dut.xin_ready.value):
                xin_shown.taken_cycle = self.cycle
                self.taken.append(self.exchanges.popleft())
                self.unanswered.append(xin_shown)
            if ready and int(dut.sum_valid.value):
                record = SUMMARY.unpack(int(dut.sum_data.value))
                record["cycle"] = self.cycle
                self.summaries.append(record)
                self.log.info("summary %s", short(record))
            if pulse is not None and pulse[0] is not None:
                self.pulse_results[pulse[0]] = (int(dut.claim_ready.value), int(dut.claim_slot.value))

    # Control pulses, one per cycle in the order given
    async def pulse(self, key=None, **fields):
        self.pulses.append((key, fields))
        while any(p[1] is fields for p in self.pulses):
            await FallingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)

    async def claim(self):
        key = object()
        await self.pulse(key, claim_valid=1)
        return self.pulse_results.pop(key)

    async def free(self, slot):
        await self.pulse(free_valid=1, free_slot=slot)

    async def open(self, session, slot, gen=0, seq=1, exchanges=32, retry=0, role=1):
        await self.pulse(open_valid=1, open_session=session, open_gen=gen, open_role=role,
                         open_retry=retry, open_burst_seq=seq, open_exchanges=exchanges,
                         open_avg_slot=slot)

    async def burst_end(self, session, gen=0, credit_delay=2):
        await self.pulse(out_valid=1, out_ready=1, out_session=session, out_gen=gen,
                         out_kind=OUT_BURST_END)
        if credit_delay is not None:
            await ClockCycles(self.dut.clk, credit_delay)
            await self.credit()

    async def outcome(self, session, kind, gen=0):
        await self.pulse(out_valid=1, out_ready=1, out_session=session, out_gen=gen, out_kind=kind)

    async def abort(self, session):
        await self.pulse(abort_valid=1, abort_ready=1, abort_session=session)

    async def credit(self, count=2):
        await self.pulse(credit_valid=1, credit_count=count)

    def send(self, exchange):
        self.exchanges.append(exchange)
        return exchange

    async def drain_exchanges(self, limit=100000):
        await self.wait_for(lambda: not self.exchanges, limit, "exchanges taken")

    async def wait_for(self, condition, limit=200000, what="condition"):
        for _ in range(limit):
            if condition():
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"timeout waiting for {what} at cycle {self.cycle}")

    async def wait_summaries(self, count, limit=200000):
        await self.wait_for(lambda: len(self.summaries) >= count, limit, f"{count} summaries")

    async def idle(self, cycles):
        await ClockCycles(self.dut.clk, cycles)

    async def wait_answers(self, limit=2000):
        await self.wait_for(lambda: not self.unanswered and not self.exchanges, limit,
                            "floor answers")

    def check_answers(self):
        """Every transfer answered once, in order, before the next transfer"""
        assert not self.answer_errors, self.answer_errors[:5]
        for exchange, after in zip(self.taken, self.taken[1:] + [None]):
            if exchange.answer_cycle is None:
                continue
            assert exchange.answer_cycle > exchange.taken_cycle
            if after is not None and after.taken_cycle is not None:
                assert exchange.answer_cycle < after.taken_cycle, "answers out of order"


def short(record):
    keys = ["status", "session", "burst_seq", "n_exchanges", "n_stored", "n_dropped", "n_used",
            "rtt_mean", "rtt_min", "variance", "n_flagged", "integrity"]
    return {key: record[key] for key in keys}
