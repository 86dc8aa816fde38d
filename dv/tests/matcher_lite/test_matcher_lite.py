"""Responder-only matcher build with 64 sessions."""
import os
import random
import sys

import cocotb
from cocotb.triggers import ClockCycles

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "matcher_unit"))

from matcher_cases import (eval_beside_retire, retire_beside_open,  # noqa: E402
                           retire_beside_open_full, timeout_under_flood)
from matcher_cases import setup as setup_with  # noqa: E402
from matcher_cases import timeout_edges, timeouts_while_held  # noqa: E402
from matcher_env import (MASK48, MEAS_DONE, MEAS_TX, OUT_NEXT, OUT_RETRY, RXK_FRAME,  # noqa: E402
                         RXK_REPORT, TXK_ACK, TXS_NO_ACK, TXS_SENT, MatcherEnv)


async def setup(dut, **kwargs):
    env = MatcherEnv(dut, **kwargs)
    await env.start()
    await env.wait_sweep()
    return env


@cocotb.test()
async def test_lite_sessions(dut):
    """Every one of the 64 sessions completes an exchange, some after a retry."""
    env = await setup(dut, seed=3, ready_prob=0.7, answer_delay=(2, 12))
    rng = random.Random(5)
    credits = 16
    tags = iter(range(1 << 20))
    done = []

    async def session_run(session):
        nonlocal credits
        while credits == 0:
            await ClockCycles(dut.clk, 1)
        credits -= 1
        retry = rng.random() < 0.3
        env.open(session, 1, retries_left=1 if retry else 0)
        token = 1
        if retry:
            env.txd(session, 1, next(tags) & 0xFF, status=TXS_NO_ACK, delay=rng.randint(1, 20))
            await env.wait_for(lambda: any(o["session"] == session and o["kind"] == OUT_RETRY
                                           for o in env.outcomes), what="retry")
            token = 2
            env.open(session, 2, retry=1)
        tx_tag, rx_tag = next(tags) & 0xFF, next(tags) & 0xFF
        t1 = rng.getrandbits(48)
        env.frame(tx_tag, MEAS_TX, t1)
        env.frame(rx_tag, MEAS_DONE, (t1 + 5000) & MASK48, delay=rng.randint(0, 100))
        env.txd(session, token, tx_tag, delay=rng.randint(1, 20))
        env.rx(session, token, rx_tag, delay=rng.randint(1, 20))
        await env.wait_for(lambda: any(o["session"] == session and o["kind"] == OUT_NEXT
                                       for o in env.outcomes), limit=40000, what="exchange")
        done.append((session, token, t1))

    async def credit_loop():
        nonlocal credits
        seen = 0
        while True:
            await ClockCycles(dut.clk, 1)
            credits += env.credits - seen
            seen = env.credits

    cocotb.start_soon(credit_loop())
    tasks = [cocotb.start_soon(session_run(session)) for session in range(64)]
    for task in tasks:
        await task
    await env.wait_for(lambda: len(env.records) == 64 and env.credits == 64, what="records")
    got = sorted((r["session"], r["token"], r["status"], r["t1"]) for r in env.records)
    assert got == sorted((s, t, "COMPLETE", t1) for s, t, t1 in done)
    env.log.info("64 sessions done, counters %s", env.counters())


@cocotb.test()
async def test_lite_initiator_events(dut):
    """Initiator events are discarded and counted in the responder-only build."""
    env = await setup(dut)
    env.rx(9, 4, 0x10, kind=RXK_FRAME, delay=1)
    env.rx(9, 5, 0x11, kind=RXK_REPORT, fu=(4, 1, 2), delay=2)
    env.txd(9, 4, 0x12, kind=TXK_ACK, status=TXS_SENT, delay=3)
    await env.idle(30)
    counts = env.counters()
    assert counts["no_burst"] == 2 and counts["protocol"] == 1, counts
    assert not env.records and not env.outcomes
    assert int(dut.avg_valid.value) == 0


@cocotb.test()
async def test_lite_causes(dut):
    """Responder records carry the RX answer's causes and the low 12 bits of burst_seq."""
    env = await setup(dut)
    for index, causes in enumerate([0b101, 0b011, 0b000]):
        session, token = 40 + index, 3
        tx_tag, rx_tag = 0x30 + 2 * index, 0x31 + 2 * index
        env.open(session, token, burst_seq=0xA000 + index)
        env.frame(tx_tag, MEAS_TX, 10 + index)
        env.frame(rx_tag, MEAS_DONE, 20 + index, integrity=causes)
        env.txd(session, token, tx_tag, delay=2)
        env.rx(session, token, rx_tag, delay=4)
    await env.wait_for(lambda: len(env.records) == 3 and env.credits == 3, what="records")
    got = {r["session"]: (r["integrity"], r["burst_seq"]) for r in env.records}
    env.log.info("expected: causes 101, 011 and 000 with burst_seq 000 to 002, no averaging")
    env.log.info("seen: %s", got)
    assert got == {40: (0b101, 0), 41: (0b011, 1), 42: (0b000, 2)}
    assert not env.avgs


@cocotb.test()
async def test_lite_retire_beside_open(dut):
    """A responder slot retires beside an open of another session, from 4 cycles before the
    acceptance of its record to 6 after."""
    env = await setup_with(dut)
    await retire_beside_open(env, range(-4, 7))


@cocotb.test()
async def test_lite_retire_beside_open_full(dut):
    """Every slot taken, and the scheduler's next open arrives 1 to 3 cycles after the credit of
    the slot that retired."""
    env = await setup_with(dut, xchg_timeout=1 << 20)
    await retire_beside_open_full(env, [1, 2, 3], initiator=False)


@cocotb.test()
async def test_lite_eval_beside_retire(dut):
    """A responder exchange is evaluated to its end beside the retirement of its session's
    previous slot, and the session's row keeps the result."""
    env = await setup_with(dut)
    await eval_beside_retire(env, range(-8, 9))


@cocotb.test()
async def test_lite_timeout_under_flood(dut):
    """Sixteen timeouts fall due, one slot every few cycles, while both MAC ports carry discarded
    events in every cycle; each TIMEOUT record comes within the stated bound."""
    env = await setup_with(dut, report_timeout=1 << 20)
    for index, timeout in enumerate((100, 1000, 5000)):
        await timeout_under_flood(env, timeout, index, list(range(16)), 20)


@cocotb.test()
async def test_lite_timeout_wrap_edge_held_records(dut):
    """The least exchange timeout while the host holds off every acceptance for 3000 cycles;
    slots opened in that time still end TIMEOUT inside the stated window."""
    env = await setup_with(dut, report_timeout=1 << 20)
    sessions = [30, 31, 32, 33, 34]
    await timeouts_while_held(env, 0, sessions, 10, hold=3000, gap=700)
    await env.wait_for(lambda: env.credits == len(sessions), what="credits")
    assert env.counters()["protocol"] == 0 and env.counters()["join_unmatched"] == 0


@cocotb.test()
async def test_lite_timeout_bounds_at_shift_edges(dut):
    """Exchange timeouts of 0, 127, 128, 511 and 512 cycles, each on eight slots opened a cycle
    apart, end inside the stated window."""
    env = await setup_with(dut)
    await timeout_edges(env, [0, 127, 128, 511, 512], list(range(50, 58)), 60)
