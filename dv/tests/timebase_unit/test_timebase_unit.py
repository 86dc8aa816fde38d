"""Directed and random tests of the time base and the frame table."""
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from swrmodel import timebase as tbmodel

M32 = (1 << 32) - 1
M48 = (1 << 48) - 1

MEAS_NONE, MEAS_PENDING, MEAS_DONE, MEAS_INVALID = 0, 1, 2, 3
MEAS_DROP_BUSY, MEAS_DROP_NOEVT, MEAS_DROP_MAP = 4, 5, 6
MEAS_DROP_OVFL, MEAS_DROP_COUNT, MEAS_DROP_INCMP = 8, 9, 10
MEAS_TX = 11
CLAIM_RX, CLAIM_TX, CANCEL = 0, 1, 2
EVT_RX, EVT_TX = 0, 1

RESET_INCR_INT = 0x930
RESET_INCR_FRAC = 0xF0F0F0F1


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class CounterModel:
    """Register-level model of the counter, updated once per rising edge.

    The trim value is taken one cycle after its strobe and the load value two
    cycles after, from the configuration seen at that edge.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        self.step = 0
        self.trim1 = 0
        self.load1 = 0
        self.addend = 0
        self.trim2 = 0
        self.load2 = 0
        self.frac = 0
        self.carry = 0
        self.time = 0
        self.epoch = 0

    def edge(self, cfg):
        step = (((cfg["incr_int"] << 32) | cfg["incr_frac"]) + sext(cfg["rate_trim"], 32)) & M48
        addend = ((self.step >> 32) + (sext(cfg["phase_trim_ps"], 32) if self.trim1 else 0)) & M48
        if self.load2:
            frac, carry, time = 0, 0, cfg["load_value"]
        else:
            total = self.frac + (self.step & M32)
            frac, carry = total & M32, total >> 32
            time = (self.time + self.addend + self.carry) & M48
        if self.load2 or self.trim2:
            self.epoch = (self.epoch + 1) & 15
        self.trim2 = self.trim1
        self.load2 = self.load1
        self.trim1 = cfg["phase_trim_stb"]
        self.load1 = cfg["load_stb"]
        self.step, self.addend = step, addend
        self.frac, self.carry, self.time = frac, carry, time


def toa_model(base, coarse, fp_pos, bw, rx_cal):
    position = coarse * 1024 + fp_pos
    product = position * 3125
    delay = (product + (1 << (5 + bw))) >> (6 + bw)
    return (base + delay - rx_cal) & M48


PULSES = ("evt_valid", "cfo_valid", "mark_valid", "req_valid", "res_valid",
          "phase_trim_stb", "load_stb")


class Env:
    """Drives the wrapper one cycle at a time and checks the counter every cycle."""

    def __init__(self, dut, seed):
        self.dut = dut
        # Tests differ by their own number and follow the run's seed
        self.rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")) * 1000 + seed)
        self.model = CounterModel()
        self.cfg = {"incr_int": RESET_INCR_INT, "incr_frac": RESET_INCR_FRAC, "rate_trim": 0,
                    "phase_trim_stb": 0, "phase_trim_ps": 0, "load_stb": 0, "load_value": 0}
        self.tx_cal = [0] * 16
        self.rx_cal = [0] * 16
        self.answers = []
        self.answer_cycles = []
        self.releases = 0
        self.taken = 0
        self.cycle = 0
        self.in_reset = True
        self.req_driven = 0
        self.rsp_ready = 1

    def set_rsp_ready(self, value):
        self.rsp_ready = value
        self.dut.rsp_ready.value = value

    def apply_cfg(self):
        for name, value in self.cfg.items():
            getattr(self.dut, name).value = value
        self.dut.tx_cal.value = sum((v & 0xFFFF) << (16 * i) for i, v in enumerate(self.tx_cal))
        self.dut.rx_cal.value = sum((v & 0xFFFF) << (16 * i) for i, v in enumerate(self.rx_cal))

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start(start_high=False))
        self.dut.rst_n.value = 0
        for name in PULSES:
            getattr(self.dut, name).value = 0
        for name in ("lookup_tag", "param_req", "param_tag", "mark_tag", "mark_status", "req_op", "req_tag", "req_slot",
                     "res_tag", "res_ok", "res_chain", "res_fp_pos", "res_snr", "res_los",
                     "res_flags", "res_integrity", "cfo_tag", "cfo_hz", "evt_kind", "evt_tag", "evt_bw", "evt_map",
                     "evt_chain", "evt_coarse", "evt_toff", "evt_phase"):
            getattr(self.dut, name).value = 0
        self.dut.rsp_ready.value = 1
        self.apply_cfg()
        await FallingEdge(self.dut.clk)
        await self.reset(3)
        # The TX calibration table is written through its port after reset
        loads = 0
        while int(self.dut.cal_busy.value):
            await self.step()
            loads += 1
        if loads:
            self.dut._log.info("TX calibration loaded through the port in %d cycles", loads)

    async def reset(self, cycles):
        self.dut.rst_n.value = 0
        self.in_reset = True
        for _ in range(cycles):
            await self.step()
        self.dut.rst_n.value = 1
        self.in_reset = False

    async def step(self, cycles=1):
        for _ in range(cycles):
            dut = self.dut
            if not self.in_reset:
                assert int(dut.time_now.value) == self.model.time, (
                    f"cycle {self.cycle}: time {int(dut.time_now.value):#x}, "
                    f"model {self.model.time:#x}")
                assert int(dut.epoch_now.value) == self.model.epoch, (
                    f"cycle {self.cycle}: epoch {int(dut.epoch_now.value)}, model {self.model.epoch}")
                if int(dut.rsp_valid.value) and self.rsp_ready:
                    self.answers.append(self.read_answer())
                    self.answer_cycles.append(self.cycle)
                if self.req_driven and int(dut.req_ready.value):
                    self.taken += 1
                self.releases += int(dut.path_release.value)
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.in_reset:
                self.model.reset()
            else:
                self.model.edge(self.cfg)
            await FallingEdge(dut.clk)
            for name in PULSES:
                getattr(dut, name).value = 0
            self.req_driven = 0
            self.cfg["phase_trim_stb"] = 0
            self.cfg["load_stb"] = 0

    def read_answer(self):
        dut = self.dut
        return {"slot": int(dut.rsp_slot.value), "tag": int(dut.rsp_tag.value),
                "status": int(dut.rsp_status.value), "stamp": int(dut.rsp_stamp.value),
                "epoch": int(dut.rsp_epoch.value), "cfo": sext(int(dut.rsp_cfo.value), 24),
                "snr": int(dut.rsp_snr.value), "los": int(dut.rsp_los.value),
                "flags": int(dut.rsp_flags.value), "chain": int(dut.rsp_chain.value),
                "integrity": int(dut.rsp_integrity.value)}

    async def event(self, kind, tag, bw=0, tone_map=0, chain=0, coarse=0, toff=0, phase=0):
        """Present one timing event and return the stamp the model expects."""
        dut = self.dut
        dut.evt_valid.value = 1
        dut.evt_kind.value = kind
        dut.evt_tag.value = tag
        dut.evt_bw.value = bw
        dut.evt_map.value = tone_map
        dut.evt_chain.value = chain
        dut.evt_coarse.value = coarse & 0xFFFF
        dut.evt_toff.value = toff & 0xFFFF
        dut.evt_phase.value = phase
        stamp = (self.model.time + phase) & M48
        epoch = self.model.epoch
        if kind == EVT_TX:
            stamp = (stamp + self.tx_cal[4 * chain + bw]) & M48
        # Keep the least spacing of timing events
        await self.step(2)
        return stamp, epoch

    async def cfo(self, tag, value):
        self.dut.cfo_valid.value = 1
        self.dut.cfo_tag.value = tag
        self.dut.cfo_hz.value = value & 0xFFFFFF
        await self.step()

    async def mark(self, tag, status):
        self.dut.mark_valid.value = 1
        self.dut.mark_tag.value = tag
        self.dut.mark_status.value = status
        await self.step()

    async def request(self, op, tag, slot):
        dut = self.dut
        taken = self.taken
        for _ in range(50):
            dut.req_valid.value = 1
            self.req_driven = 1
            dut.req_op.value = op
            dut.req_tag.value = tag
            dut.req_slot.value = slot
            await self.step()
            if self.taken > taken:
                return
        raise AssertionError(f"join request for tag {tag:#x} not taken")

    def set_result(self, tag, ok, chain=0, fp_pos=0, snr=0, los=0, flags=0, causes=0):
        dut = self.dut
        dut.res_valid.value = 1
        dut.res_tag.value = tag
        dut.res_ok.value = ok
        dut.res_chain.value = chain
        dut.res_fp_pos.value = fp_pos & ((1 << 23) - 1)
        dut.res_snr.value = snr
        dut.res_los.value = los
        dut.res_flags.value = flags
        dut.res_integrity.value = causes

    async def result(self, tag, ok, chain=0, fp_pos=0, snr=0, los=0, flags=0, causes=0):
        """Present a result and hold it until the time base takes it."""
        for _ in range(50):
            self.set_result(tag, ok, chain, fp_pos, snr, los, flags, causes)
            ready = int(self.dut.res_ready.value)
            await self.step()
            if ready:
                return
        raise AssertionError(f"result for tag {tag:#x} not taken")

    def lookup(self, tag):
        self.dut.lookup_tag.value = tag

    async def params(self, tag):
        """Read an entry's RX parameters as the admission does, one cycle after the grant."""
        dut = self.dut
        for _ in range(4):
            dut.param_req.value = 1
            dut.param_tag.value = tag
            await Timer(1, "ns")
            granted = int(dut.param_gnt.value)
            await self.step()
            if granted:
                break
        else:
            raise AssertionError(f"parameter read of {tag:#x} not granted")
        dut.param_req.value = 0
        return {"live": int(dut.param_live.value), "bw": int(dut.param_bw.value),
                "map": int(dut.param_map.value), "chains_m1": int(dut.param_chains_m1.value),
                "toff": sext(int(dut.param_toff.value), 16)}

    async def take_answer(self, limit=20):
        for _ in range(limit):
            if self.answers:
                return self.answers.pop(0)
            await self.step()
        raise AssertionError("no join answer")


@cocotb.test()
async def counter_trims_and_loads(dut):
    """Rate and phase trims, loads and the 48-bit wrap against the register model."""
    env = Env(dut, 11)
    await env.start()
    rng = env.rng
    trims = loads = 0
    for cycle in range(4000):
        roll = rng.random()
        if roll < 0.01:
            env.cfg["incr_int"] = rng.choice([RESET_INCR_INT, 1000, 0xFFFF, 0])
            env.cfg["incr_frac"] = rng.getrandbits(32)
        elif roll < 0.03:
            env.cfg["rate_trim"] = rng.getrandbits(32)
        elif roll < 0.06:
            env.cfg["phase_trim_stb"] = 1
            env.cfg["phase_trim_ps"] = rng.getrandbits(32)
            trims += 1
        elif roll < 0.08:
            env.cfg["load_stb"] = 1
            env.cfg["load_value"] = rng.choice([M48 - rng.randrange(50000), rng.getrandbits(48)])
            loads += 1
            if rng.random() < 0.3:
                env.cfg["phase_trim_stb"] = 1
                env.cfg["phase_trim_ps"] = rng.getrandbits(32)
        env.apply_cfg()
        await env.step()
        if cycle % 1000 == 999:
            dut._log.info("cycle %d: time %#x epoch %d", cycle + 1, env.model.time, env.model.epoch)
    dut._log.info("%d trims and %d loads matched the model", trims, loads)


@cocotb.test()
async def tod_claims(dut):
    """TX events with calibration, claims answered at once, misses and cancels."""
    env = Env(dut, 12)
    env.tx_cal = [env.rng.randrange(-30000, 30000) for _ in range(16)]
    await env.start()
    env.cfg["load_stb"] = 1
    env.cfg["load_value"] = M48 - 20000
    env.apply_cfg()
    await env.step(5)
    expected = {}
    for tag in range(40, 48):
        chain, bw = env.rng.randrange(4), env.rng.randrange(4)
        stamp, epoch = await env.event(EVT_TX, tag, bw=bw, chain=chain,
                                       phase=env.rng.randrange(2352))
        expected[tag] = (stamp, epoch, chain)
    await env.step(3)
    for slot, tag in enumerate(range(40, 48)):
        await env.request(CLAIM_TX, tag, slot)
        answer = await env.take_answer()
        stamp, epoch, chain = expected[tag]
        assert answer["status"] == MEAS_TX, answer
        assert (answer["slot"], answer["tag"]) == (slot, tag), answer
        assert answer["stamp"] == stamp, f"ToD {answer['stamp']:#x}, expected {stamp:#x}"
        assert answer["epoch"] == epoch and answer["chain"] == chain, answer
        dut._log.info("tag %d: ToD %#x", tag, stamp)
    # A released entry, an RX claim of a TX frame and a foreign tag all miss
    await env.event(EVT_TX, 50)
    await env.step(3)
    for op, tag in ((CLAIM_TX, 40), (CLAIM_RX, 50), (CLAIM_TX, 66)):
        await env.request(op, tag, 9)
        answer = await env.take_answer()
        assert answer["status"] == MEAS_NONE and answer["stamp"] == 0, answer
        assert (answer["tag"], answer["slot"]) == (tag, 9), answer
    # A cancel drops the claim, and the entry can be claimed again
    await env.event(EVT_RX, 51)
    await env.step(3)
    await env.request(CLAIM_RX, 51, 3)
    await env.request(CANCEL, 51, 4)
    await env.request(CLAIM_RX, 51, 5)
    answer = await env.take_answer(5)
    assert answer["status"] == MEAS_NONE and answer["slot"] == 5, "claim of a claimed entry must miss"
    await env.request(CANCEL, 51, 3)
    await env.request(CLAIM_RX, 51, 6)
    await env.step(5)
    assert not env.answers, "a pending RX claim must wait"
    await env.mark(51, MEAS_DROP_MAP)
    answer = await env.take_answer()
    assert (answer["status"], answer["slot"]) == (MEAS_DROP_MAP, 6), answer
    dut._log.info("misses, cancel and reclaim behaved as specified")


@cocotb.test()
async def toa_join_orders(dut):
    """ToA across the 48-bit wrap, with claims before and after the result."""
    env = Env(dut, 13)
    rng = env.rng
    env.rx_cal = [rng.randrange(-30000, 30000) for _ in range(16)]
    await env.start()
    env.cfg["load_stb"] = 1
    env.cfg["load_value"] = M48 - 40000
    env.apply_cfg()
    await env.step(5)
    frames = {}
    toa_wraps = 0
    for tag in range(100, 116):
        bw = rng.randrange(4)
        coarse = rng.randrange(-2000, 2000)
        base, epoch = await env.event(EVT_RX, tag, bw=bw, coarse=coarse, chain=3,
                                      phase=rng.randrange(2352), toff=rng.randrange(-500, 500))
        frames[tag] = {"bw": bw, "coarse": coarse, "base": base, "epoch": epoch}
        await env.cfo(tag, rng.randrange(-(1 << 23), 1 << 23))
    await env.step(4)
    # Record the CFO values by a second write, the last one wins
    for tag in frames:
        value = rng.randrange(-(1 << 23), 1 << 23)
        frames[tag]["cfo"] = value
        await env.cfo(tag, value)
    for tag in frames:
        env.lookup(tag)
        await env.step()
        assert int(dut.lookup_hit.value) == 1, f"lookup of {tag} missed"
        param = await env.params(tag)
        assert param["live"] == 1 and param["bw"] == frames[tag]["bw"], param
        assert param["chains_m1"] == 3, param
        await env.mark(tag, MEAS_PENDING)
    done = invalid = 0
    for index, tag in enumerate(frames):
        frame = frames[tag]
        early = index % 2 == 0
        if early:
            await env.request(CLAIM_RX, tag, index % 16)
            await env.step(3)
            assert not env.answers, "claim answered before the result"
        ok = index % 5 != 4
        chain = rng.randrange(4)
        fp_pos = rng.randrange(-(1 << 22), 1 << 22)
        releases = env.releases
        await env.result(tag, ok, chain=chain, fp_pos=fp_pos, snr=index, los=2 * index, flags=0x40,
                         causes=index % 8)
        # Without PHY writes the result is ready again 16 cycles after its acceptance
        busy = 1
        while not int(dut.res_ready.value):
            busy += 1
            await env.step()
        assert busy == 16, f"result took {busy} cycles"
        assert env.releases == releases + 1, "path_release must pulse once"
        if not early:
            await env.request(CLAIM_RX, tag, index % 16)
        answer = await env.take_answer()
        if ok:
            expected = toa_model(frame["base"], frame["coarse"], fp_pos, frame["bw"],
                                 env.rx_cal[4 * chain + frame["bw"]])
            assert answer["status"] == MEAS_DONE, answer
            assert answer["stamp"] == expected, f"ToA {answer['stamp']:#x}, expected {expected:#x}"
            toa_wraps += (expected < frame["base"]) != (fp_pos + frame["coarse"] * 1024 < 0)
            done += 1
        else:
            assert answer["status"] == MEAS_INVALID and answer["stamp"] == 0, answer
            invalid += 1
        assert answer["cfo"] == frame["cfo"], answer
        assert answer["epoch"] == frame["epoch"] and answer["chain"] == chain, answer
        assert (answer["snr"], answer["los"], answer["flags"]) == (index, 2 * index, 0x40)
        assert answer["integrity"] == (index % 8 if ok else 0), answer
    assert int(dut.cnt_meas_done.value) == done
    assert int(dut.cnt_meas_invalid.value) == invalid
    wraps = sum(1 for f in frames.values() if f["base"] < (1 << 40))
    dut._log.info("%d valid and %d invalid results matched, %d bases and %d ToAs past the wrap",
                  done, invalid, wraps, toa_wraps)


@cocotb.test()
async def lookup_and_marks(dut):
    """Lookup misses for TX, other tags and admitted frames, and the mark rules."""
    env = Env(dut, 14)
    await env.start()
    await env.event(EVT_RX, 0x23, bw=2, tone_map=5, chain=1, toff=-77)
    await env.event(EVT_TX, 0x24)
    await env.step(3)
    env.lookup(0x23)
    await env.step()
    assert int(dut.lookup_hit.value) == 1
    param = await env.params(0x23)
    assert (param["live"], param["bw"], param["map"], param["toff"]) == (1, 2, 5, -77), param
    assert (await env.params(0x24))["live"] == 0, "a TX entry must not read as a live RX entry"
    assert (await env.params(0x33))["live"] == 0, "another tag must not read as live"
    for tag in (0x24, 0x13, 0x33):
        env.lookup(tag)
        await env.step()
        assert int(dut.lookup_hit.value) == 0, f"lookup of {tag:#x} must miss"
    # Admission happens once
    await env.mark(0x23, MEAS_PENDING)
    env.lookup(0x23)
    await env.step()
    assert int(dut.lookup_hit.value) == 0, "an admitted frame must miss"
    # A second PENDING is ignored, a drop from PENDING applies, later marks do not
    await env.mark(0x23, MEAS_PENDING)
    await env.mark(0x23, MEAS_DROP_OVFL)
    await env.mark(0x23, MEAS_DROP_BUSY)
    await env.mark(0x23, MEAS_PENDING)
    await env.mark(0x24, MEAS_DROP_COUNT)
    await env.result(0x23, 1, fp_pos=5)
    await env.step(8)
    await env.request(CLAIM_RX, 0x23, 2)
    answer = await env.take_answer()
    assert answer["status"] == MEAS_DROP_OVFL and answer["stamp"] == 0, answer
    await env.request(CLAIM_TX, 0x24, 3)
    answer = await env.take_answer()
    assert answer["status"] == MEAS_TX, answer
    assert int(dut.cnt_orphan.value) == 1, "the late result must count as an orphan"
    # CFO for a missing frame is counted
    await env.cfo(0x77, 5)
    await env.step(5)
    assert int(dut.cnt_orphan.value) == 2
    dut._log.info("lookup and mark rules held")


@cocotb.test()
async def reuse_after_wrap(dut):
    """300 frames through the 16 entries, some never claimed, and stale tags after the wrap."""
    env = Env(dut, 15)
    rng = env.rng
    await env.start()
    evicted = lost = 0
    live = {}
    for frame in range(300):
        tag = (frame + 200) & 0xFF
        index = tag & 15
        if index in live:
            if live[index] == "claimed":
                lost += 1
            elif live[index] == "live":
                evicted += 1
        await env.event(EVT_RX, tag, coarse=frame)
        live[index] = "live"
        await env.step(3)
        await env.mark(tag, MEAS_PENDING)
        roll = rng.random()
        if roll < 0.5:
            await env.result(tag, 1, fp_pos=0)
            await env.step(6)
            await env.request(CLAIM_RX, tag, frame % 16)
            answer = await env.take_answer()
            assert answer["status"] == MEAS_DONE and answer["tag"] == tag, answer
            live[index] = "released"
        elif roll < 0.6:
            await env.request(CLAIM_RX, tag, frame % 16)
            live[index] = "claimed"
        # A stale tag of the same index never matches
        stale = (tag - 16) & 0xFF
        await env.request(CLAIM_RX, stale, 15)
        answer = await env.take_answer()
        assert answer["status"] == MEAS_NONE and answer["tag"] == stale, answer
    await env.step(3)
    assert int(dut.cnt_evict.value) == evicted, f"evict {int(dut.cnt_evict.value)} != {evicted}"
    assert int(dut.cnt_claim_lost.value) == lost
    dut._log.info("300 frames: %d evicted unclaimed, %d claims lost", evicted, lost)


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with entries, a waiting claim and a result in flight, then use at once."""
    env = Env(dut, 16)
    await env.start()
    for tag in range(8):
        await env.event(EVT_RX, tag)
    await env.step(3)
    await env.mark(3, MEAS_PENDING)
    await env.request(CLAIM_RX, 3, 1)
    await env.result(3, 1, fp_pos=100)
    await env.reset(2)
    assert int(dut.rsp_valid.value) == 0
    # First cycle after reset: a timing event is taken
    base, epoch = await env.event(EVT_RX, 9, coarse=10)
    assert int(dut.cnt_meas_done.value) == 0 and int(dut.cnt_orphan.value) == 0
    for tag in range(8):
        env.lookup(tag)
        await env.step()
        assert int(dut.lookup_hit.value) == 0, f"entry {tag} survived reset"
    env.lookup(9)
    await env.step()
    assert int(dut.lookup_hit.value) == 1
    await env.mark(9, MEAS_PENDING)
    await env.result(9, 1, fp_pos=0)
    await env.step(6)
    await env.request(CLAIM_RX, 9, 0)
    answer = await env.take_answer()
    assert answer["stamp"] == toa_model(base, 10, 0, 0, 0) and answer["epoch"] == epoch, answer
    dut._log.info("reset cleared the table and the first event after it was stamped")


@cocotb.test()
async def answer_backpressure(dut):
    """Answers held by rsp_ready, and requests held off while a miss answer waits."""
    env = Env(dut, 17)
    await env.start()
    await env.event(EVT_TX, 0x61)
    await env.step(3)
    env.set_rsp_ready(0)
    await env.request(CLAIM_TX, 0x61, 1)
    await env.request(CLAIM_RX, 0x62, 2)
    # A further request waits while the miss answer cannot reach the answer register
    for _ in range(6):
        dut.req_valid.value = 1
        dut.req_op.value = CLAIM_RX
        dut.req_tag.value = 0x63
        dut.req_slot.value = 3
        assert int(dut.req_ready.value) == 0, "a request must wait while a miss answer waits"
        await env.step()
    env.set_rsp_ready(1)
    await env.step(6)
    got = [(a["tag"], a["slot"], a["status"]) for a in env.answers]
    assert got == [(0x61, 1, MEAS_TX), (0x62, 2, MEAS_NONE)], got
    assert env.taken == 2
    dut._log.info("answers in order under backpressure: %s", got)


@cocotb.test()
async def same_cycle_writes_and_least_spacing(dut):
    """Event, CFO, result and ToD in one cycle, then events at the least spacing, all kept."""
    env = Env(dut, 18)
    rng = env.rng
    env.tx_cal = [rng.randrange(-30000, 30000) for _ in range(16)]
    env.rx_cal = [rng.randrange(-30000, 30000) for _ in range(16)]
    await env.start()
    env.cfg["load_stb"] = 1
    env.cfg["load_value"] = M48 - 30000
    env.apply_cfg()
    await env.step(5)
    table = tbmodel.FrameTable()
    ftab = dut.u_dut.u_ftab

    def present_event(kind, tag, bw, tone_map=0, chain=0, coarse=0, toff=0, phase=0):
        dut.evt_valid.value = 1
        dut.evt_kind.value = kind
        dut.evt_tag.value = tag
        dut.evt_bw.value = bw
        dut.evt_map.value = tone_map
        dut.evt_chain.value = chain
        dut.evt_coarse.value = coarse & 0xFFFF
        dut.evt_toff.value = toff & 0xFFFF
        dut.evt_phase.value = phase
        if kind == EVT_TX:
            stamp = tbmodel.tod(env.model.time, phase, env.tx_cal[4 * chain + bw])
        else:
            stamp = tbmodel.ts_add(env.model.time, phase)
        table.event(kind, tag, stamp, env.model.epoch, bw=bw, tone_map=tone_map,
                    chain_field=chain, coarse=coarse, toff=toff)

    def present_cfo(tag, value):
        dut.cfo_valid.value = 1
        dut.cfo_tag.value = tag
        dut.cfo_hz.value = value & 0xFFFFFF
        table.cfo(tag, value)

    # Measure frame 0x30, claim it early so the answer waits for the result
    first = 0x30
    present_event(EVT_RX, first, 2, tone_map=3, chain=3, coarse=-321, toff=45, phase=777)
    await env.step()
    await env.step(2)
    await env.mark(first, MEAS_PENDING)
    table.lookup(first).status = "MEAS_PENDING"
    await env.request(CLAIM_RX, first, 7)
    fp_pos, chain = rng.randrange(-(1 << 22), 1 << 22), 2
    entry = table.lookup(first)
    expected_toa = tbmodel.toa(entry.stamp, 0, entry.coarse, fp_pos, entry.bw,
                               env.rx_cal[4 * chain + entry.bw])

    # One cycle: a TX event (its ToD), a CFO for the measured frame and its result
    tags = [0x41 + index for index in range(14)]
    kinds = [EVT_TX if index % 3 == 0 else EVT_RX for index in range(len(tags))]
    assert int(dut.res_ready.value) == 1, "the result must be taken at once"
    present_event(kinds[0], tags[0], 3, chain=1, phase=rng.randrange(2352))
    present_cfo(first, -123456)
    env.set_result(first, 1, chain=chain, fp_pos=fp_pos, snr=31, los=17, flags=0x21, causes=5)
    await env.step()
    dut._log.info("event, CFO, result and ToD presented in one cycle")

    # Timing events two cycles apart, with CFO values in the event and between events
    held_back = 0
    for index in range(1, len(tags)):
        for gap in (1, 0):
            if gap == 0:
                present_event(kinds[index], tags[index], rng.randrange(4),
                              tone_map=rng.randrange(8), chain=rng.randrange(4),
                              coarse=rng.randrange(-3000, 3000), toff=rng.randrange(-900, 900),
                              phase=rng.randrange(2352))
                if kinds[index] == EVT_RX and index % 2 == 0:
                    present_cfo(tags[index], rng.randrange(-(1 << 23), 1 << 23))
            elif kinds[index - 1] == EVT_RX:
                present_cfo(tags[index - 1], rng.randrange(-(1 << 23), 1 << 23))
            held_back += int(ftab.result_write_req.value) and not int(ftab.result_write_grant.value)
            await env.step()
    dut._log.info("%d events two cycles apart, result writes held back for %d cycles",
                  len(tags), held_back)
    assert held_back > 0, "the result's writes must have waited for the events"
    assert not env.answers, "the measured frame was answered while its writes waited"

    # The measured frame completes with the CFO of its own cycle
    answer = await env.take_answer(30)
    assert (answer["tag"], answer["slot"], answer["status"]) == (first, 7, MEAS_DONE), answer
    assert answer["stamp"] == expected_toa, f"ToA {answer['stamp']:#x}, model {expected_toa:#x}"
    assert answer["cfo"] == table.lookup(first).cfo_hz, answer
    assert answer["epoch"] == entry.epoch and answer["chain"] == chain, answer
    assert (answer["snr"], answer["los"], answer["flags"]) == (31, 17, 0x21), answer
    assert answer["integrity"] == 5, answer
    table.release(first)

    # Every event of the run kept its fields, time, epoch and CFO
    for slot, tag in enumerate(tags):
        entry = table.lookup(tag)
        if entry.kind == EVT_RX:
            env.lookup(tag)
            await env.step()
            assert int(dut.lookup_hit.value) == 1, f"lookup of {tag:#x} missed"
            param = await env.params(tag)
            got = (param["bw"], param["map"], param["chains_m1"], param["toff"])
            assert param["live"] == 1, (tag, param)
            assert got == (entry.bw, entry.tone_map, entry.chain_field, entry.toff), (tag, got)
            await env.mark(tag, MEAS_DROP_BUSY)
            await env.request(CLAIM_RX, tag, slot)
            answer = await env.take_answer()
            assert answer["status"] == MEAS_DROP_BUSY and answer["stamp"] == 0, answer
        else:
            await env.request(CLAIM_TX, tag, slot)
            answer = await env.take_answer()
            assert answer["status"] == MEAS_TX, answer
            assert answer["stamp"] == entry.stamp, (
                f"ToD of {tag:#x} {answer['stamp']:#x}, model {entry.stamp:#x}")
            assert answer["chain"] == entry.chain_field, answer
        assert (answer["tag"], answer["slot"]) == (tag, slot), answer
        assert answer["epoch"] == entry.epoch, answer
        assert answer["cfo"] == entry.cfo_hz, f"CFO of {tag:#x}: {answer}, model {entry.cfo_hz}"
        assert answer["integrity"] == 0, answer
        table.release(tag)
    assert int(dut.cnt_orphan.value) == 0 and int(dut.cnt_evict.value) == 0
    assert int(dut.cnt_meas_done.value) == 1
    dut._log.info("all %d events of the run and the measured frame matched the model", len(tags))


@cocotb.test()
async def tx_event_during_result(dut):
    """A TX event at every cycle of a result's processing, ToA and ToD both exact."""
    env = Env(dut, 19)
    rng = env.rng
    env.tx_cal = [rng.randrange(-30000, 30000) for _ in range(16)]
    env.rx_cal = [rng.randrange(-30000, 30000) for _ in range(16)]
    await env.start()
    env.cfg["load_stb"] = 1
    # Keep the high half of every stamp far from zero, so a wrong high half shows
    env.cfg["load_value"] = 0x5A5A_5A00_0000
    env.apply_cfg()
    await env.step(5)

    # Count the cycles in which a calibration read takes the port from the held time word
    lost = {"cycles": 0}

    async def watch_lost():
        while True:
            await RisingEdge(dut.clk)
            lost["cycles"] += int(dut.u_dut.read_lost.value)

    cocotb.start_soon(watch_lost())

    for offset in range(20):
        rx_tag, tx_tag = 0x40 + offset, 0x88 + offset
        bw = rng.randrange(4)
        coarse = rng.randrange(-2000, 2000)
        base, _ = await env.event(EVT_RX, rx_tag, bw=bw, coarse=coarse,
                                  phase=rng.randrange(2352))
        await env.mark(rx_tag, MEAS_PENDING)
        chain = rng.randrange(4)
        fp_pos = rng.randrange(-(1 << 22), 1 << 22)
        await env.result(rx_tag, 1, chain=chain, fp_pos=fp_pos)

        # Present the TX event the chosen number of cycles after the acceptance
        await env.step(offset)
        tx_chain, tx_bw = rng.randrange(4), rng.randrange(4)
        tod, _ = await env.event(EVT_TX, tx_tag, bw=tx_bw, chain=tx_chain,
                                 phase=rng.randrange(2352))
        while not int(dut.res_ready.value):
            await env.step()

        await env.request(CLAIM_RX, rx_tag, 1)
        answer = await env.take_answer()
        expected = toa_model(base, coarse, fp_pos, bw, env.rx_cal[4 * chain + bw])
        assert answer["status"] == MEAS_DONE, answer
        assert answer["stamp"] == expected, (
            f"offset {offset}: ToA {answer['stamp']:#x}, expected {expected:#x}")
        await env.request(CLAIM_TX, tx_tag, 2)
        answer = await env.take_answer()
        assert answer["status"] == MEAS_TX and answer["stamp"] == tod, (
            f"offset {offset}: ToD {answer['stamp']:#x}, expected {tod:#x}")
        dut._log.info("TX event %d cycles after the result: ToA and ToD match", offset)

    assert lost["cycles"] >= 1, "no TX event took the port from the held time word"
    dut._log.info("the held time word was read again %d times", lost["cycles"])


@cocotb.test()
async def claim_meets_result(dut):
    """A claim taken at the edge that writes the result, or with a drop mark, is answered once."""
    env = Env(dut, 20)
    await env.start()
    rng = env.rng
    ftab = dut.u_dut.u_ftab

    def present_claim(tag, slot):
        dut.req_valid.value = 1
        dut.req_op.value = CLAIM_RX
        dut.req_tag.value = tag
        dut.req_slot.value = slot
        env.req_driven = 1

    # Claim a cycle before, at and after the edge that writes the result's status
    for number, offset in enumerate((-1, 0, 1)):
        tag, slot, bw = 0x70 + number, rng.randrange(16), rng.randrange(4)
        coarse = rng.randrange(-2000, 2000)
        fp_pos = rng.randrange(-(1 << 22), 1 << 22)
        base, _ = await env.event(EVT_RX, tag, bw=bw, coarse=coarse)
        await env.mark(tag, MEAS_PENDING)
        await env.result(tag, 1, fp_pos=fp_pos)
        for _ in range(40):
            toa_write = (int(ftab.result_write_req.value) and int(ftab.result_write_grant.value)
                         and not int(ftab.result_write_quality.value))
            if (offset < 0 and toa_write) or (offset >= 0 and int(ftab.result_written.value)):
                break
            await env.step()
        else:
            raise AssertionError("the result's writes never came")
        if offset > 0:
            await env.step()
        written_now = int(ftab.result_written.value)
        taken = env.taken
        present_claim(tag, slot)
        await env.step()
        assert env.taken == taken + 1, "the claim must be taken in the chosen cycle"
        assert written_now == int(offset == 0)
        await env.step(30)
        got = [(a["tag"], a["slot"], a["status"]) for a in env.answers]
        assert got == [(tag, slot, MEAS_DONE)], f"claim {offset:+d} cycles from the write: {got}"
        expected = toa_model(base, coarse, fp_pos, bw, 0)
        assert env.answers[0]["stamp"] == expected, env.answers[0]
        env.answers.clear()
        dut._log.info("claim %+d cycles from the result write: answered once, slot %d", offset,
                      slot)

    # A drop mark in the cycle of the claim
    tag, slot = 0x78, rng.randrange(16)
    await env.event(EVT_RX, tag)
    await env.step(2)
    dut.mark_valid.value = 1
    dut.mark_tag.value = tag
    dut.mark_status.value = MEAS_DROP_BUSY
    present_claim(tag, slot)
    await env.step()
    await env.step(30)
    got = [(a["tag"], a["slot"], a["status"]) for a in env.answers]
    assert got == [(tag, slot, MEAS_DROP_BUSY)], f"claim with a drop mark: {got}"
    dut._log.info("claim in the cycle of a drop mark: answered once, slot %d", slot)


@cocotb.test()
async def cfo_meets_answer_fetch(dut):
    """CFO values presented around a claim's answer fetch, against the cycle of the load."""
    env = Env(dut, 23)
    rng = env.rng
    await env.start()
    await env.step(3)
    counts = {"before": 0, "after": 0}
    index = 0
    for final in ("drop", "result"):
        for stall in (None, 2, 3):
            for offset in range(-1, 7):
                tag = 0x40 + index % 0x40
                slot = index % 16
                index += 1
                first = rng.randrange(-(1 << 23), 1 << 23) if index % 2 else None
                await env.event(EVT_RX, tag)
                await env.step(2)
                if first is not None:
                    await env.cfo(tag, first)
                if final == "drop":
                    await env.mark(tag, MEAS_DROP_MAP)
                    status = MEAS_DROP_MAP
                else:
                    await env.mark(tag, MEAS_PENDING)
                    ok = index % 3 != 0
                    await env.result(tag, ok, fp_pos=index)
                    while not int(dut.res_ready.value):
                        await env.step()
                    status = MEAS_DONE if ok else MEAS_INVALID
                await env.step(2)
                assert not env.answers, "no answer may wait before the claim"
                env.answer_cycles.clear()

                # Claim in cycle 1, the CFO value at the offset from the claim, and a parameter
                # read that takes the read port in the stall cycle
                value = rng.randrange(-(1 << 23), 1 << 23)
                cfo_cycle = None
                for step in range(12):
                    if step == 1:
                        assert int(dut.req_ready.value), "the claim must be taken at once"
                        dut.req_valid.value = 1
                        env.req_driven = 1
                        dut.req_op.value = CLAIM_RX
                        dut.req_tag.value = tag
                        dut.req_slot.value = slot
                    if step == offset + 1:
                        dut.cfo_valid.value = 1
                        dut.cfo_tag.value = tag
                        dut.cfo_hz.value = value & 0xFFFFFF
                        cfo_cycle = env.cycle
                    if step == stall:
                        dut.param_req.value = 1
                        dut.param_tag.value = tag
                    await env.step()
                    dut.param_req.value = 0
                answer = await env.take_answer()
                answer_cycle = env.answer_cycles.pop(0)

                # The answer is loaded at the edge before it shows, and carries every CFO value
                # written at an earlier edge
                late = cfo_cycle > answer_cycle - 2
                expected = (first or 0) if late else value
                assert (answer["tag"], answer["slot"], answer["status"]) == (tag, slot, status), answer
                assert answer["cfo"] == expected, (
                    f"{final}, stall {stall}, CFO {cfo_cycle - answer_cycle} cycles from the "
                    f"answer: CFO {answer['cfo']}, expected {expected}")
                counts["after" if late else "before"] += 1
    assert counts["before"] and counts["after"], counts
    dut._log.info("%d CFO values before the load and %d after it matched", counts["before"],
                  counts["after"])


@cocotb.test()
async def causes_in_join_answer(dut):
    """Causes stored with the arrival time, answered only with MEAS_DONE, and gone after reuse."""
    env = Env(dut, 20)
    await env.start()

    # Every cause pattern on a valid and on an invalid result
    for causes in range(8):
        for ok in (1, 0):
            tag = 0x60 + 2 * causes + (1 - ok)
            await env.event(EVT_RX, tag, bw=causes % 4, chain=1)
            await env.mark(tag, MEAS_PENDING)
            await env.result(tag, ok, chain=causes % 4, fp_pos=1000 * causes, snr=causes, flags=0x10,
                             causes=causes)
            await env.request(CLAIM_RX, tag, causes)
            answer = await env.take_answer(30)
            expected = causes if ok else 0
            assert answer["status"] == (MEAS_DONE if ok else MEAS_INVALID), answer
            assert answer["integrity"] == expected, f"causes {answer['integrity']:#x}, expected {expected:#x}"
    dut._log.info("eight cause patterns answered with MEAS_DONE and cleared with MEAS_INVALID")

    # A flagged frame, then its index reused by a dropped frame, a TX frame and a clean result
    for reuse, kind in ((0x10, "drop"), (0x20, "tx"), (0x30, "clean")):
        old = 0x05 + reuse
        await env.event(EVT_RX, old, bw=2)
        await env.mark(old, MEAS_PENDING)
        await env.result(old, 1, causes=7)
        await env.request(CLAIM_RX, old, 1)
        answer = await env.take_answer(30)
        assert answer["integrity"] == 7, answer
        new = old + 0x40
        if kind == "tx":
            await env.event(EVT_TX, new, bw=1, chain=2)
            await env.request(CLAIM_TX, new, 2)
            answer = await env.take_answer(30)
            assert answer["status"] == MEAS_TX, answer
        elif kind == "drop":
            await env.event(EVT_RX, new, bw=2)
            await env.mark(new, MEAS_DROP_MAP)
            await env.request(CLAIM_RX, new, 2)
            answer = await env.take_answer(30)
            assert answer["status"] == MEAS_DROP_MAP, answer
        else:
            await env.event(EVT_RX, new, bw=2)
            await env.mark(new, MEAS_PENDING)
            await env.result(new, 1, causes=0)
            await env.request(CLAIM_RX, new, 2)
            answer = await env.take_answer(30)
            assert answer["status"] == MEAS_DONE, answer
        assert answer["integrity"] == 0, f"{kind}: causes {answer['integrity']:#x} left from the old frame"

    # A miss answer carries none
    await env.request(CLAIM_RX, 0xEE, 3)
    answer = await env.take_answer(30)
    assert answer["status"] == MEAS_NONE and answer["integrity"] == 0, answer
    dut._log.info("reused entries and a miss answered without causes")
