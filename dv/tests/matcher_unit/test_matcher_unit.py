"""Directed and random tests of the MAC event matcher."""
import random

import cocotb
from cocotb.triggers import ClockCycles

from matcher_env import (JOIN_CANCEL, MASK48, MEAS_DONE, MEAS_DROP_INCMP, MEAS_TX, OUT_BURST_END,
                         OUT_NEXT, OUT_RETRY, RXK_FRAME, RXK_REPORT, RXK_RESPONSE, TXK_ACK,
                         TXS_ACKED, TXS_NO_ACK, TXS_SENT, MatcherEnv)


async def setup(dut, **kwargs):
    timeouts = {key: kwargs.pop(key) for key in ["xchg_timeout", "report_timeout"] if key in kwargs}
    env = MatcherEnv(dut, **kwargs)
    await env.start(**timeouts)
    await env.wait_sweep()
    return env


def responder(env, session, token, tag_tx, tag_rx, t1, t4, epoch=0, rx_first=False, toa_delay=0):
    env.open(session, token)
    env.frame(tag_tx, MEAS_TX, t1, epoch)
    env.frame(tag_rx, MEAS_DONE, t4, epoch, delay=toa_delay)
    if rx_first:
        env.rx(session, token, tag_rx, delay=4)
        env.txd(session, token, tag_tx, delay=8)
    else:
        env.txd(session, token, tag_tx, delay=4)
        env.rx(session, token, tag_rx, delay=8)


@cocotb.test()
async def test_responder_basic(dut):
    """Two sessions, one exchange each, stamps and outcomes."""
    env = await setup(dut)
    responder(env, 3, 10, 0x20, 0x21, 1000, 5000)
    responder(env, 5, 77, 0x22, 0x23, 2000, 9000)
    await env.wait_for(lambda: len(env.records) == 2 and len(env.outcomes) == 2 and env.credits == 2,
                       what="two records")
    by_session = {r["session"]: r for r in env.records}
    assert by_session[3]["status"] == "COMPLETE" and by_session[3]["t1"] == 1000
    assert by_session[3]["t4"] == 5000 and by_session[3]["token"] == 10
    assert by_session[5]["status"] == "COMPLETE" and by_session[5]["t4"] == 9000
    for out in env.outcomes:
        assert out["kind"] == OUT_NEXT and out["fu_valid"] == 1
    env.log.info("records %s", env.records)


@cocotb.test()
async def test_timestamp_wrap(dut):
    """t1 just below the 48-bit wrap and t4 just above it."""
    env = await setup(dut)
    t1 = MASK48 - 100
    t4 = 250
    responder(env, 1, 200, 0x30, 0x31, t1, t4)
    await env.wait_for(lambda: len(env.records) == 1 and env.credits == 1, what="record")
    record = env.records[0]
    assert record["t1"] == t1 and record["t4"] == t4 and record["status"] == "COMPLETE"
    assert env.outcomes[0]["t1"] == t1 and env.outcomes[0]["t4"] == t4
    env.log.info("wrap record t4 - t1 = %d", (record["t4"] - record["t1"]) & MASK48)


@cocotb.test()
async def test_join_order(dut):
    """MAC RX event before and after the ToA is ready, TX-done after the response."""
    env = await setup(dut)
    responder(env, 2, 5, 0x40, 0x41, 111, 222, toa_delay=0)
    responder(env, 4, 6, 0x42, 0x43, 333, 444, toa_delay=400)
    responder(env, 6, 7, 0x44, 0x45, 555, 666, rx_first=True, toa_delay=50)
    await env.wait_for(lambda: len(env.records) == 3 and env.credits == 3, what="records")
    assert sorted(r["status"] for r in env.records) == ["COMPLETE"] * 3
    late = [r for r in env.records if r["session"] == 4][0]
    assert late["t4"] == 444


@cocotb.test()
async def test_invalid_and_epoch(dut):
    """A dropped measurement gives INVALID and a trim between stamps gives TB_STEP."""
    env = await setup(dut)
    env.open(1, 9)
    env.frame(0x50, MEAS_TX, 100, 1)
    env.frame(0x51, MEAS_DROP_INCMP, 0, 1)
    env.txd(1, 9, 0x50, delay=3)
    env.rx(1, 9, 0x51, delay=5)
    responder(env, 2, 9, 0x52, 0x53, 300, 400)
    env.frames[0x53]["epoch"] = 2
    await env.wait_for(lambda: len(env.records) == 2 and env.credits == 2, what="records")
    status = {r["session"]: r for r in env.records}
    assert status[1]["status"] == "INVALID" and status[1]["toa_valid"] == 0
    assert status[2]["status"] == "TB_STEP"
    assert all(o["fu_valid"] == 0 for o in env.outcomes)


@cocotb.test()
async def test_retry_and_fail(dut):
    """No acknowledgment with retries left, then one with none left."""
    env = await setup(dut)
    env.open(7, 1, retries_left=1)
    env.txd(7, 1, 0x60, status=TXS_NO_ACK, delay=3)
    await env.wait_for(lambda: len(env.outcomes) == 1, what="retry outcome")
    assert env.outcomes[0]["kind"] == OUT_RETRY and env.outcomes[0]["token"] == 1
    env.open(7, 2, retry=1, retries_left=0)
    env.txd(7, 1, 0x60, status=TXS_ACKED, delay=2)
    env.txd(7, 2, 0x61, status=TXS_NO_ACK, delay=5)
    await env.wait_for(lambda: len(env.records) == 1 and env.credits == 1, what="failed record")
    record = env.records[0]
    assert record["status"] == "FAILED" and record["token"] == 2 and record["retries"] == 1
    assert env.outcomes[1]["kind"] == OUT_NEXT
    assert env.counters()["stale"] == 1


@cocotb.test()
async def test_timeout(dut):
    """A slot whose response never comes times out."""
    env = await setup(dut, xchg_timeout=300)
    env.open(9, 40)
    env.frame(0x70, MEAS_TX, 1)
    env.txd(9, 40, 0x70, delay=2)
    await env.wait_for(lambda: len(env.records) == 1 and env.credits == 1, what="timeout")
    assert env.records[0]["status"] == "TIMEOUT" and env.records[0]["t1"] == 1
    assert env.outcomes[0]["kind"] == OUT_NEXT
    env.rx(9, 40, 0x71, delay=1)
    env.rx(9, 39, 0x72, delay=2)
    env.rx(9, 41, 0x73, delay=3)
    await env.idle(40)
    counts = env.counters()
    assert counts["duplicate"] == 1 and counts["stale"] == 1 and counts["out_of_order"] == 1, counts


@cocotb.test()
async def test_abort_in_flight(dut):
    """Abort with the ToA still pending cancels the claim and ends the slot."""
    env = await setup(dut)
    env.open(12, 3)
    env.frame(0x80, MEAS_TX, 10)
    env.frame(0x81, MEAS_DONE, 20, delay=100000)
    env.txd(12, 3, 0x80, delay=2)
    env.rx(12, 3, 0x81, delay=4)
    await env.idle(40)
    env.abort(12)
    await env.wait_for(lambda: env.abort_done == 1 and len(env.records) == 1 and env.credits == 1,
                       what="abort")
    assert env.records[0]["status"] == "ABORTED"
    assert any(item[0] == "request" and item[2] == JOIN_CANCEL and item[4] == 0x81
               for item in env.join_log)
    assert not env.outcomes
    env.txd(12, 3, 0x80, delay=1)
    await env.idle(20)
    assert env.counters()["duplicate"] + env.counters()["stale"] + env.counters()["out_of_order"] == 1


@cocotb.test()
async def test_initiator_burst(dut):
    """Every report one exchange late, the last after the close, one missing."""
    env = await setup(dut, report_timeout=3000)
    session = 20
    env.open(session, 50, role=1, exchanges=5, avg_slot=3, burst_seq=7)
    env.txd(session, 50, 0x90, status=TXS_ACKED, delay=3)
    await env.idle(30)
    peer = {}
    tag = 0xA0
    for index in range(5):
        token = 100 + index
        t2, t3 = 10_000 * (index + 1), 10_000 * (index + 1) + 400
        t1, t4 = 5_000 * (index + 1), 5_000 * (index + 1) + 900
        peer[token] = (t1, t4)
        env.frame(tag, MEAS_DONE, t2, cfo=-1234)
        env.frame(tag + 1, MEAS_TX, t3)
        fu = None
        if index > 0 and index != 3:
            fu = (token - 1, *peer[token - 1])
        env.rx(session, token, tag, kind=RXK_FRAME, fu=fu, delay=2)
        env.txd(session, token, tag + 1, kind=TXK_ACK, status=TXS_SENT, delay=6)
        tag += 2
        await env.wait_for(lambda: sum(o["kind"] == OUT_NEXT for o in env.outcomes) == index + 1,
                           what=f"local outcome {index}")
        await env.idle(20)
    env.close(session)
    await env.idle(20)
    env.rx(session, 105, 0xF0, kind=RXK_REPORT, fu=(104, *peer[104]), delay=2)
    await env.wait_for(lambda: any(o["kind"] == OUT_BURST_END for o in env.outcomes),
                       limit=20000, what="burst end")
    await env.wait_for(lambda: env.credits == 2, what="credits")
    status = {r["token"]: r["status"] for r in env.records}
    assert status == {100: "COMPLETE", 101: "COMPLETE", 102: "NO_REPORT", 103: "COMPLETE",
                      104: "COMPLETE"}, status
    assert len(env.avgs) == 5
    for item in env.avgs:
        if item["stamps_valid"]:
            record = [r for r in env.records if r["t2"] == item["t2"]][0]
            assert item["t1"] == record["t1"] and item["t4"] == record["t4"]
            assert item["cfo"] == -1234 and item["avg_slot"] == 3
    end = [o for o in env.outcomes if o["kind"] == OUT_BURST_END][0]
    assert end["cycle"] > max(a["cycle"] for a in env.avgs)
    assert end["token"] == 50
    env.log.info("burst records %s", status)


@cocotb.test()
async def test_random_responder(dut):
    """Random responder traffic with a lossy, duplicating MAC and backpressure everywhere."""
    seed = cocotb.RANDOM_SEED if hasattr(cocotb, "RANDOM_SEED") else 1
    env = await setup(dut, seed=seed, ready_prob=0.6, answer_delay=(2, 30), xchg_timeout=1500)
    rng = random.Random(seed + 7)
    credits = 16
    expected = []
    tag = [0]

    def next_tag():
        tag[0] = (tag[0] + 1) & 0xFF
        return tag[0]

    async def session_loop(session, count):
        nonlocal credits
        token = rng.randint(1, 255)
        for _ in range(count):
            while credits == 0:
                await ClockCycles(dut.clk, 1)
            credits -= 1
            retries = rng.randint(0, 2)
            env.open(session, token, retries_left=retries)
            attempt = 0
            while True:
                ack = rng.random() < 0.75 or attempt == retries and rng.random() < 0.5
                tx_tag, rx_tag = next_tag(), next_tag()
                t1 = rng.getrandbits(48)
                t4 = (t1 + rng.randint(1, 1 << 20)) & MASK48
                env.frame(tx_tag, MEAS_TX, t1)
                lost = rng.random() < 0.08
                dropped = rng.random() < 0.08
                env.frame(rx_tag, MEAS_DROP_INCMP if dropped else MEAS_DONE, 0 if dropped else t4,
                          delay=rng.randint(0, 300))
                if ack:
                    env.txd(session, token, tx_tag, delay=rng.randint(1, 40))
                    if not lost:
                        env.rx(session, token, rx_tag, delay=rng.randint(1, 40))
                    if rng.random() < 0.2 and not lost:
                        env.rx(session, token, rx_tag, delay=rng.randint(60, 200))
                    status = "TIMEOUT" if lost else ("INVALID" if dropped else "COMPLETE")
                    expected.append((session, token, status, t1 if status != "INVALID" else None))
                    env.log.debug("exchange %d/%d tags %02x %02x at %d", session, token, tx_tag,
                                  rx_tag, env.cycle)
                else:
                    env.txd(session, token, tx_tag, status=TXS_NO_ACK, delay=rng.randint(1, 40))
                    if attempt == retries:
                        expected.append((session, token, "FAILED", None))
                start = len([o for o in env.outcomes if o["session"] == session])
                await env.wait_for(
                    lambda: len([o for o in env.outcomes if o["session"] == session]) > start,
                    limit=40000, what=f"outcome of session {session}")
                outcome = [o for o in env.outcomes if o["session"] == session][-1]
                token = token % 255 + 1
                if outcome["kind"] == OUT_RETRY:
                    attempt += 1
                    await ClockCycles(dut.clk, rng.randint(1, 30))
                    env.open(session, token, retry=1, retries_left=retries - attempt)
                    continue
                break
            while env.credits < 16 - credits - 0 and False:
                pass
            await ClockCycles(dut.clk, rng.randint(0, 50))

    async def credit_loop():
        nonlocal credits
        seen = 0
        while True:
            await ClockCycles(dut.clk, 1)
            if env.credits > seen:
                credits += env.credits - seen
                seen = env.credits

    cocotb.start_soon(credit_loop())
    tasks = [cocotb.start_soon(session_loop(session, 12)) for session in range(10)]
    for task in tasks:
        await task
    await env.idle(3000)
    got = sorted((r["session"], r["token"], r["status"]) for r in env.records)
    want = sorted((s, t, st) for s, t, st, _ in expected)
    if got != want:
        for item in sorted(set(got) ^ set(want)):
            env.log.error("mismatch %s", item)
        for item in env.join_log:
            env.log.info("join %s", item)
    assert got == want, "records differ"
    for record in env.records:
        match = [e for e in expected if e[:3] == (record["session"], record["token"], record["status"])]
        if match[0][3] is not None:
            assert record["t1"] == match[0][3]
    assert env.credits == len(expected)
    env.log.info("%d exchanges, counters %s", len(expected), env.counters())


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with exchanges in flight, then an exchange right after the sweep."""
    env = await setup(dut)
    for session in range(4):
        env.open(session, 1)
        env.txd(session, 1, 0x10 + session, delay=5)
    await env.idle(12)
    env.txd_queue.clear()
    env.opens.clear()
    await env.reset()
    env.records.clear()
    env.outcomes.clear()
    env.credits = 0
    assert int(dut.sweep_busy.value) == 1
    assert int(dut.txd_ready.value) == 0 and int(dut.rx_ready.value) == 0
    await env.wait_sweep()
    responder(env, 0, 2, 0x20, 0x21, 5, 6)
    await env.wait_for(lambda: len(env.records) == 1 and env.credits == 1, what="record after reset")
    assert env.records[0]["status"] == "COMPLETE" and env.records[0]["token"] == 2
