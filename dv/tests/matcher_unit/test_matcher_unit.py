"""Directed and random tests of the MAC event matcher."""
import random
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from matcher_cases import (Tags, counter_change, eval_beside_retire, finish_reports, hold_reports, last_answer,
                           no_change, outcomes_of, records_of, release_accepts, requested,
                           retire_beside_open, retire_beside_open_full, timeout_under_flood,
                           until)
from matcher_env import (JOIN_CANCEL, MASK48, MEAS_DONE, MEAS_DROP_INCMP, MEAS_TX, OUT_BURST_END,
                         OUT_NEXT, OUT_RETRY, RXK_FRAME, RXK_REPORT, RXK_RESPONSE, TXK_ACK,
                         TXS_ACKED, TXS_NO_ACK, TXS_SENT, MatcherEnv, dump_slots)
from matcher_cases import (END_TO_RECORD, timeout_edges, timeout_shift,  # noqa: E402
                           timeouts_in_window)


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
    seed = cocotb.RANDOM_SEED
    env = await setup(dut, seed=seed, ready_prob=0.6, answer_delay=(2, 30), xchg_timeout=1500)
    rng = random.Random(seed + 7)
    credits = 16
    expected = []
    tag = [0]
    stale_sent = [0]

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
                if rng.random() < 0.2:
                    stale = (token - 2) % 255 + 1
                    env.rx(session, stale, next_tag(), delay=rng.randint(0, 30))
                    stale_sent[0] += 1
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
    counts = env.counters()
    assert counts["stale"] >= stale_sent[0] > 0, (counts, stale_sent)
    env.log.info("%d exchanges, %d stale events, counters %s", len(expected), stale_sent[0], counts)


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
    env.ready_prob = 1.0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ReadOnly()
    for name in ["txd_ready", "rx_ready", "out_valid", "rec_valid", "avg_valid", "join_req_valid",
                 "join_rsp_ready", "credit_valid", "abort_ready", "close_ready"]:
        assert int(getattr(dut, name).value) == 0, f"{name} high in the first cycle of reset"
    env.log.info("every port closed in the first cycle of reset")
    await ClockCycles(dut.clk, 1)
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


@cocotb.test()
async def test_abort_with_retry_open(dut):
    """A retry open in the same cycle as the abort reaches the table first."""
    env = await setup(dut)
    env.open(7, 1, retries_left=1)
    env.txd(7, 1, 0x60, status=TXS_NO_ACK, delay=3)
    await env.wait_for(lambda: len(env.outcomes) == 1, what="retry outcome")
    env.open(7, 2, retry=1, retries_left=0)
    env.abort(7)
    await env.wait_for(lambda: env.abort_done == 1 and len(env.records) == 1 and env.credits == 1,
                       what="abort")
    record = env.records[0]
    assert record["status"] == "ABORTED" and record["token"] == 2 and record["retries"] == 1
    assert env.counters()["protocol"] == 0
    assert len(env.outcomes) == 1


@cocotb.test()
async def test_back_to_back(dut):
    """Open, TX-done and response of one session in consecutive cycles, answers at once."""
    env = await setup(dut)
    for round_index in range(3):
        token = 10 + round_index
        env.frame(0x10 + 2 * round_index, MEAS_TX, 100 * token)
        env.frame(0x11 + 2 * round_index, MEAS_DONE, 100 * token + 7)
        env.open(4, token)
        env.txd(4, token, 0x10 + 2 * round_index, delay=1)
        env.rx(4, token, 0x11 + 2 * round_index, delay=1)
        env.rx(4, token, 0x11 + 2 * round_index, delay=2)
        await env.wait_for(lambda: len(env.records) == round_index + 1 and
                           env.credits == round_index + 1, what="record")
        await env.idle(2)
    assert [r["status"] for r in env.records] == ["COMPLETE"] * 3
    assert [r["t4"] for r in env.records] == [1007, 1107, 1207]
    assert env.counters()["duplicate"] == 3


@cocotb.test()
async def test_abort_then_event(dut):
    """An abort and a response of the same session back to back, then a new exchange."""
    env = await setup(dut)
    env.open(5, 3)
    env.frame(0x30, MEAS_TX, 70)
    env.txd(5, 3, 0x30, delay=2)
    await env.wait_for(lambda: any(item[0] == "answer" for item in env.join_log), what="t1")
    env.abort(5)
    env.rx(5, 3, 0x31, delay=0)
    await env.wait_for(lambda: env.abort_done == 1 and len(env.records) == 1 and env.credits == 1,
                       what="abort")
    await env.idle(10)
    assert env.records[0]["status"] == "ABORTED"
    counts = env.counters()
    assert counts["duplicate"] + counts["stale"] + counts["out_of_order"] == 1, counts
    responder(env, 5, 4, 0x32, 0x33, 80, 90)
    await env.wait_for(lambda: len(env.records) == 2 and env.credits == 2, what="next exchange")
    assert env.records[1]["status"] == "COMPLETE" and env.records[1]["token"] == 4
    assert env.counters()["protocol"] == 0


@cocotb.test()
async def test_random_initiator(dut):
    """Random initiator bursts with late and missing reports and backpressure everywhere."""
    seed = cocotb.RANDOM_SEED
    env = await setup(dut, seed=seed, ready_prob=0.6, answer_delay=(2, 8), report_timeout=1500,
                      xchg_timeout=3000)
    rng = random.Random(seed + 11)
    expected = {}
    tags = iter(range(1, 1 << 20))

    def tag():
        return next(tags) & 0xFF

    peer_tokens = {}

    async def burst(session, number):
        token = rng.randint(1, 255)
        exchanges = rng.randint(2, 6)
        env.open(session, token, role=1, exchanges=exchanges, avg_slot=session % 8,
                 burst_seq=number)
        env.txd(session, token, tag(), status=TXS_ACKED, delay=rng.randint(1, 10))
        await env.wait_for(lambda: not [e for _, e in env.txd_queue if e["session"] == session],
                           what="burst request")
        await ClockCycles(dut.clk, 10)
        peer_token = peer_tokens.setdefault(session, rng.randint(1, 255))
        previous = None
        for _ in range(exchanges):
            peer_token = peer_token % 255 + 1
            rx_tag, tx_tag = tag(), tag()
            t2 = rng.getrandbits(48)
            t3 = (t2 + rng.randint(100, 5000)) & MASK48
            t1, t4 = rng.getrandbits(48), rng.getrandbits(48)
            env.frame(rx_tag, MEAS_DONE, t2, cfo=rng.randint(-5000, 5000),
                      delay=rng.randint(0, 20))
            env.frame(tx_tag, MEAS_TX, t3)
            fu = None
            if previous is not None and rng.random() < 0.8:
                fu = previous[1]
                expected[(session, previous[0])] = ("COMPLETE",) + previous[1][1:]
            env.rx(session, peer_token, rx_tag, kind=RXK_FRAME, fu=fu, delay=0)
            if rng.random() < 0.2:
                env.rx(session, peer_token, rx_tag, kind=RXK_FRAME, delay=rng.randint(1, 4))
            env.txd(session, peer_token, tx_tag, kind=TXK_ACK, status=TXS_SENT,
                    delay=rng.randint(1, 6))
            expected[(session, peer_token)] = ("NO_REPORT", 0, 0)
            previous = (peer_token, (peer_token, t1, t4))
            await ClockCycles(dut.clk, rng.randint(20, 80))
            # Send the next frame only once the matcher has taken this one. A frame that waits
            # for its lane holds every RX event, while TX-done events go on, and a burst keeps
            # only two acknowledgments ahead of their frames, so a third would push one out.
            await env.wait_for(lambda: not [e for _, e in env.rx_queue if e["session"] == session],
                               what="peer frame taken")
        peer_tokens[session] = peer_token
        # Close only after the matcher took the last frame, because a frame still waiting at
        # the RX port is counted as no_burst once the close is taken
        await env.wait_for(lambda: not [e for _, e in env.rx_queue if e["session"] == session],
                           what="last peer frame")
        env.close(session)
        await env.wait_for(lambda: not env.close_pending(session), what="close")
        if rng.random() < 0.8:
            expected[(session, previous[0])] = ("COMPLETE",) + previous[1][1:]
            env.rx(session, previous[0], tag(), kind=RXK_REPORT, fu=previous[1],
                   delay=rng.randint(1, 30))
        try:
            await env.wait_for(lambda: len([o for o in env.outcomes if o["session"] == session and
                                            o["kind"] == OUT_BURST_END]) == number + 1,
                               limit=40000, what=f"burst end of session {session}")
        except AssertionError:
            env.log.error("records %s", [r for r in env.records if r["session"] == session])
            env.log.error("outcomes %s", [o for o in env.outcomes if o["session"] == session])
            env.log.error("queues %s %s", env.txd_queue, env.rx_queue)
            env.log.error("avgs %d records %d accepts %s", len(env.avgs), len(env.records),
                          list(env.pending_accept))
            env.log.error("expected %s", {k: v[0] for k, v in expected.items() if k[0] == session})
            for line in dump_slots(dut):
                env.log.error("%s", line)
            raise

    async def session_loop(session):
        for number in range(2):
            await burst(session, number)
            await ClockCycles(dut.clk, rng.randint(1, 40))

    tasks = [cocotb.start_soon(session_loop(session)) for session in range(30, 34)]
    for task in tasks:
        await task
    await env.idle(100)
    got = {(r["session"], r["token"]): r for r in env.records}
    assert len(got) == len(env.records), "two records for one exchange"
    assert set(got) == set(expected), f"{sorted(set(got) ^ set(expected))}"
    for key, (status, t1, t4) in expected.items():
        record = got[key]
        assert record["status"] == status, (key, record["status"], status)
        if status == "COMPLETE":
            assert record["t1"] == t1 and record["t4"] == t4
    assert len(env.avgs) == len(env.records)
    valid = sum(item["stamps_valid"] for item in env.avgs)
    assert valid == sum(1 for status, _, _ in expected.values() if status == "COMPLETE")
    for end in [o for o in env.outcomes if o["kind"] == OUT_BURST_END]:
        before = [a for a in env.avgs if a["session"] == end["session"] and a["cycle"] < end["cycle"]]
        assert before, "burst end before its exchanges"
    assert env.credits == 2 * 2 * 4
    locals_ = sum(1 for o in env.outcomes if o["kind"] == OUT_NEXT)
    assert locals_ == len(expected), (locals_, len(expected))
    env.log.info("%d initiator exchanges, %d lane stall cycles, counters %s", len(expected),
                 env.stall_cycles, env.counters())


@cocotb.test()
async def test_burst_close_and_fail(dut):
    """A burst closed before its request is acknowledged, and a burst request that fails."""
    env = await setup(dut)
    env.open(40, 9, role=1, exchanges=4)
    env.close(40)
    await env.wait_for(lambda: env.close_done == 1, what="close")
    env.txd(40, 9, 0x11, status=TXS_ACKED, delay=2)
    await env.wait_for(lambda: any(o["kind"] == OUT_BURST_END for o in env.outcomes) and
                       env.credits == 2, what="burst end after a close")
    assert not env.records
    env.open(41, 20, role=1, exchanges=4)
    env.txd(41, 20, 0x12, status=TXS_NO_ACK, delay=2)
    await env.wait_for(lambda: env.credits == 4, what="failed burst")
    assert [r["status"] for r in env.records] == ["FAILED"]
    assert env.records[0]["role"] == 1 and env.records[0]["token"] == 20
    ends = [o for o in env.outcomes if o["kind"] == OUT_BURST_END]
    assert len(ends) == 2 and ends[1]["token"] == 20
    env.rx(41, 77, 0x13, kind=RXK_FRAME, delay=1)
    await env.idle(20)
    assert env.counters()["no_burst"] == 1


@cocotb.test()
async def test_ack_before_frame(dut):
    """The TX-done of our acknowledgment overtakes the peer frame's RX event."""
    env = await setup(dut)
    env.open(50, 5, role=1, exchanges=2, avg_slot=1)
    env.txd(50, 5, 0x21, status=TXS_ACKED, delay=2)
    await env.idle(30)
    env.frame(0x22, MEAS_DONE, 1000)
    env.frame(0x23, MEAS_TX, 1500)
    env.txd(50, 60, 0x23, kind=TXK_ACK, status=TXS_SENT, delay=0)
    env.rx(50, 60, 0x22, kind=RXK_FRAME, delay=6)
    await env.wait_for(lambda: sum(o["kind"] == OUT_NEXT for o in env.outcomes) == 1,
                       what="local outcome")
    env.close(50)
    env.rx(50, 61, 0x24, kind=RXK_REPORT, fu=(60, 400, 2400), delay=10)
    await env.wait_for(lambda: env.credits == 2, what="burst end")
    record = env.records[0]
    assert record["status"] == "COMPLETE" and record["t2"] == 1000 and record["t3"] == 1500
    assert record["t1"] == 400 and record["t4"] == 2400
    assert env.avgs[0]["stamps_valid"] == 1


@cocotb.test()
async def test_timeout_late_answer(dut):
    """A slot times out with its ToA pending, and the late answer is discarded."""
    env = await setup(dut, xchg_timeout=300)
    env.cancel_withdraws = False
    env.open(11, 8)
    env.frame(0x40, MEAS_TX, 123)
    env.frame(0x41, MEAS_DONE, 456, delay=900)
    env.txd(11, 8, 0x40, delay=2)
    env.rx(11, 8, 0x41, delay=4)
    await env.wait_for(lambda: len(env.records) == 1 and env.credits == 1, what="timeout")
    record = env.records[0]
    assert record["status"] == "TIMEOUT" and record["t1"] == 123 and record["t4"] == 0
    assert record["toa_valid"] == 0
    assert any(item[0] == "request" and item[2] == JOIN_CANCEL and item[4] == 0x41
               for item in env.join_log)
    await env.wait_for(lambda: any(item[0] == "answer" and item[3] == 0x41 for item in env.join_log),
                       what="late answer")
    await env.idle(20)
    assert env.counters()["join_unmatched"] == 1
    assert len(env.records) == 1 and len(env.outcomes) == 1
    responder(env, 11, 9, 0x42, 0x43, 1, 2)
    await env.wait_for(lambda: len(env.records) == 2, what="next exchange")
    assert env.records[1]["status"] == "COMPLETE"


@cocotb.test()
async def test_token_wrap_classes(dut):
    """Unmatched tokens are classified across the 8-bit wrap."""
    env = await setup(dut)
    responder(env, 2, 255, 0x50, 0x51, 10, 20)
    await env.wait_for(lambda: len(env.records) == 1, what="exchange 255")
    record = env.records[0]
    assert record["snr"] == 30 and record["los"] == 5 and record["toa_chain"] == 1
    for delay, token in enumerate([255, 254, 128, 1, 127], start=1):
        env.rx(2, token, 0x60 + delay, delay=delay)
    await env.idle(40)
    counts = env.counters()
    assert counts["duplicate"] == 1, counts
    assert counts["stale"] == 2, counts
    assert counts["out_of_order"] == 2, counts
    responder(env, 2, 1, 0x70, 0x71, 30, 40)
    await env.wait_for(lambda: len(env.records) == 2, what="exchange after the wrap")
    assert env.records[1]["token"] == 1 and env.records[1]["status"] == "COMPLETE"


@cocotb.test()
async def test_lane_stall(dut):
    """A frame waits for a lane whose record the host has not taken yet."""
    env = await setup(dut)
    session = 60
    env.open(session, 1, role=1, exchanges=3, avg_slot=2)
    env.txd(session, 1, 0x01, status=TXS_ACKED, delay=2)
    await env.idle(20)
    env.hold_records = True
    stamps = {}
    for index, token in enumerate([31, 32, 33]):
        rx_tag, tx_tag = 0x40 + 2 * index, 0x41 + 2 * index
        env.frame(rx_tag, MEAS_DONE, 1000 * token)
        env.frame(tx_tag, MEAS_TX, 1000 * token + 50)
        stamps[token] = (token, 7 * token, 9 * token)
        fu = stamps[token - 1] if token > 31 else None
        env.rx(session, token, rx_tag, kind=RXK_FRAME, fu=fu, delay=1)
        env.txd(session, token, tx_tag, kind=TXK_ACK, status=TXS_SENT, delay=3)
        if index < 2:
            await env.wait_for(lambda: sum(o["kind"] == OUT_NEXT for o in env.outcomes) == index + 1,
                               what=f"local outcome {index}")
        await env.idle(30)
    assert env.stall_cycles > 20, env.stall_cycles
    assert sum(o["kind"] == OUT_NEXT for o in env.outcomes) == 2
    env.log.info("frame 33 held for %d cycles behind an undelivered record", env.stall_cycles)
    env.hold_records = False
    await env.wait_for(lambda: sum(o["kind"] == OUT_NEXT for o in env.outcomes) == 3,
                       what="third local outcome")
    env.close(session)
    env.rx(session, 34, 0x50, kind=RXK_REPORT, fu=stamps[33], delay=5)
    await env.wait_for(lambda: env.credits == 2, what="burst end")
    assert [r["token"] for r in env.records] == [31, 32, 33]
    assert all(r["status"] == "COMPLETE" for r in env.records)
    assert [r["t1"] for r in env.records] == [7 * 31, 7 * 32, 7 * 33]
    assert len(env.avgs) == 3



def join_requests(env, slot):
    return [(item[2], item[4]) for item in env.join_log if item[0] == "request" and item[3] == slot]


async def resend_behind_cancel(env, first_stamp, second_stamp, hold_claim):
    """Open with one re-send left, its response and a TX-done with no acknowledgment, then the
    re-send and its response with the same tag, all while the join port is held."""
    session, tag = 1, 0x10
    env.open(session, 1, retries_left=1)
    env.frame(tag, MEAS_DONE, first_stamp, delay=60)
    # Hold the port with the first claim in it, or only once the claim has gone
    if hold_claim:
        env.hold_requests = True
    env.rx(session, 1, tag, delay=2)
    if hold_claim:
        await env.wait_for(lambda: int(env.dut.join_req_valid.value), what="first RX claim")
    else:
        await env.wait_for(lambda: any(item[0] == "request" for item in env.join_log),
                           what="first RX claim")
        env.hold_requests = True
    env.txd(session, 1, 0x11, status=TXS_NO_ACK, delay=1)
    await env.wait_for(lambda: len(env.outcomes) == 1, what="retry outcome")
    assert env.outcomes[0]["kind"] == OUT_RETRY
    env.open(session, 2, retry=1, retries_left=0)
    env.rx(session, 2, tag, delay=1)
    await env.wait_for(lambda: not env.rx_queue, what="re-send response taken")
    await env.idle(6)
    env.hold_requests = False
    await env.idle(4)
    env.frame(tag, MEAS_DONE, second_stamp)
    env.frame(0x12, MEAS_TX, 500)
    env.txd(session, 2, 0x12, status=TXS_ACKED, delay=4)
    await env.wait_for(lambda: len(env.records) == 1 and env.credits == 1, what="record")
    return env.records[0]


async def check_resend(dut, hold_claim):
    env = await setup(dut, xchg_timeout=600)
    record = await resend_behind_cancel(env, 1111, 2222, hold_claim)
    requests = join_requests(env, 0)
    rx_requests = [item for item in requests if item[0] != 1]
    env.log.info("expected: RX claim, cancel, RX claim of tag 0x10 in slot 0, then a COMPLETE "
                 "record with t4 2222 from the re-send")
    env.log.info("seen: RX requests %s, record %s t4 %d", rx_requests, record["status"],
                 record["t4"])
    assert rx_requests == [(0, 0x10), (JOIN_CANCEL, 0x10), (0, 0x10)], requests
    assert record["status"] == "COMPLETE" and record["token"] == 2 and record["retries"] == 1
    assert record["t4"] == 2222 and record["t1"] == 500


@cocotb.test()
async def test_resend_cancel_order(dut):
    """The formal counterexample: the cancel waits behind its own claim in the held join port,
    and the re-send's claim of the same tag must still follow the cancel."""
    await check_resend(dut, hold_claim=True)


@cocotb.test()
async def test_resend_cancel_locked(dut):
    """The cancel waits in the held join port, and the re-send's claim must not be lost."""
    await check_resend(dut, hold_claim=False)


@cocotb.test()
async def test_late_answer_after_cancel(dut):
    """The frame table answers a cancelled claim after taking its cancel, while the re-send's
    claim of the same tag waits in the held join port; the late answer must not join it."""
    env = await setup(dut, xchg_timeout=600)
    env.cancel_withdraws = False
    session, tag = 1, 0x10
    env.open(session, 1, retries_left=1)
    env.frame(tag, MEAS_DONE, 1111, delay=80)
    env.rx(session, 1, tag, delay=2)
    await env.wait_for(lambda: any(item[0] == "request" for item in env.join_log),
                       what="first RX claim")
    env.txd(session, 1, 0x11, status=TXS_NO_ACK, delay=1)
    await env.wait_for(lambda: (JOIN_CANCEL, tag) in join_requests(env, 0), what="cancel")
    env.hold_requests = True
    await env.wait_for(lambda: len(env.outcomes) == 1, what="retry outcome")
    env.open(session, 2, retry=1, retries_left=0)
    env.rx(session, 2, tag, delay=1)
    await env.wait_for(lambda: int(env.dut.join_req_valid.value), what="re-send claim")
    await env.wait_for(lambda: any(item[0] == "answer" for item in env.join_log), what="late answer")
    env.frame(tag, MEAS_DONE, 2222)
    env.frame(0x12, MEAS_TX, 500)
    env.hold_requests = False
    env.txd(session, 2, 0x12, status=TXS_ACKED, delay=4)
    await env.wait_for(lambda: len(env.records) == 1 and env.credits == 1, what="record")
    record = env.records[0]
    env.log.info("expected: the late answer (t4 1111) is counted unmatched and the record "
                 "takes t4 2222 from the re-send's own answer")
    env.log.info("seen: record %s t4 %d, unmatched answers %d", record["status"], record["t4"],
                 env.counters()["join_unmatched"])
    assert [item for item in join_requests(env, 0) if item[0] != 1] == \
        [(0, tag), (JOIN_CANCEL, tag), (0, tag)]
    assert record["status"] == "COMPLETE" and record["t4"] == 2222 and record["t1"] == 500
    assert env.counters()["join_unmatched"] == 1


async def count_eval_meets_answer(env, hits):
    """Count cycles in which a joining answer sets the check of the slot whose check is taken."""
    dut, core = env.dut, env.core
    while True:
        await FallingEdge(dut.clk)
        await ReadOnly()
        if not int(dut.rst_n.value):
            continue
        joins = int(core.rsp_take.value) and (int(core.tx_join.value) or int(core.rx_join.value))
        if joins and int(core.take_eval.value) and \
                int(core.eval_pick.value) == int(dut.join_rsp_slot.value):
            hits[0] += 1


@cocotb.test()
async def test_answer_meets_eval_clear(dut):
    """A join answer sets a slot's check in the cycle that the pipeline takes the same slot's
    check from the answer before it; the set must win, so the slot still ends COMPLETE."""
    env = await setup(dut, answer_delay=(1, 1), xchg_timeout=5000)
    hits = [0]
    cocotb.start_soon(count_eval_meets_answer(env, hits))
    session = 3
    for index, gap in enumerate([0, 1, 2, 3, 4, 2, 2, 5]):
        token = index + 1
        tx_tag, rx_tag = 0x20 + 2 * index, 0x21 + 2 * index
        # Both claims go out first, then the RX answer is taken just ahead of the TX answer
        env.frame(rx_tag, MEAS_DONE, 9000 + index, delay=60)
        env.frame(tx_tag, MEAS_TX, 1000 + index, delay=60 + gap)
        env.open(session, token)
        env.txd(session, token, tx_tag, delay=2)
        env.rx(session, token, rx_tag, delay=4)
        start = env.cycle
        await env.wait_for(lambda: len(env.records) == index + 1 and env.credits == index + 1,
                           what=f"record {index}")
        record = env.records[-1]
        env.log.info("exchange %d: TX answer %d cycles after the RX answer, record %s after %d "
                     "cycles", index, gap, record["status"], env.cycle - start)
        assert record["status"] == "COMPLETE" and record["token"] == token
        assert record["t1"] == 1000 + index and record["t4"] == 9000 + index
        assert env.cycle - start < 200, "the slot waited for its timeout"
    env.log.info("expected: at least one answer taken in the cycle its slot's check was taken")
    env.log.info("seen: %d such cycles", hits[0])
    assert hits[0] > 0, "the answer never met the check clear"


@cocotb.test()
async def test_claim_meets_result(dut):
    """The frame table answers each claim in the cycle after taking it, because the result was
    written in the cycle of the claim; every exchange is answered once and ends COMPLETE."""
    env = await setup(dut, answer_delay=(0, 0), xchg_timeout=5000)
    hits = [0]
    cocotb.start_soon(count_eval_meets_answer(env, hits))
    for index in range(12):
        session, token = 1 + index % 3, 1 + index
        tx_tag, rx_tag = 0x60 + 2 * index, 0x61 + 2 * index
        responder(env, session, token, tx_tag, rx_tag, 500 + index, 7000 + index,
                  rx_first=bool(index & 1))
        await env.wait_for(lambda: len(env.records) == index + 1 and env.credits == index + 1,
                           what=f"record {index}")
    answers = [item for item in env.join_log if item[0] == "answer"]
    env.log.info("expected: 24 answers, each one cycle after its claim, and 12 COMPLETE records")
    env.log.info("seen: %d answers, records %s, check collisions %d", len(answers),
                 [r["status"] for r in env.records], hits[0])
    assert len(answers) == 24
    assert all(r["status"] == "COMPLETE" for r in env.records)
    assert sorted(r["t4"] for r in env.records) == [7000 + i for i in range(12)]
    assert env.counters()["join_unmatched"] == 0


@cocotb.test()
async def test_open_queue_full(dut):
    """Sixteen opens in consecutive cycles, given while the session table is still being
    cleared after reset, each followed at once by its TX-done and response. The opens wait in
    the queue, take the sixteen slots in order and end COMPLETE, and a second round takes the
    slots again."""
    env = MatcherEnv(dut)
    await env.start()
    for round_index in range(2):
        base = 10 + 20 * round_index
        for session in range(16):
            token = base + session
            tx_tag, rx_tag = (2 * session) & 0xFF, (2 * session + 1) & 0xFF
            env.frame(tx_tag + 64 * round_index, MEAS_TX, 1000 * token)
            env.frame(rx_tag + 64 * round_index, MEAS_DONE, 1000 * token + 5)
            env.open(session, token)
            env.txd(session, token, tx_tag + 64 * round_index, delay=1)
            env.rx(session, token, rx_tag + 64 * round_index, delay=1)
        if round_index == 0:
            assert int(dut.sweep_busy.value) == 1, "the opens were meant to meet the sweep"
            env.log.info("sixteen opens queued during the session table sweep")
        await env.wait_for(lambda: len(env.records) == 16 * (round_index + 1) and
                           env.credits == 16 * (round_index + 1), what=f"round {round_index}")
    env.log.info("expected: 32 COMPLETE records with their own tokens and stamps, no protocol "
                 "count")
    env.log.info("seen: %d records, counters %s", len(env.records), env.counters())
    assert all(r["status"] == "COMPLETE" for r in env.records)
    for record in env.records:
        assert record["token"] in (10 + record["session"], 30 + record["session"])
        assert record["t1"] == 1000 * record["token"] and record["t4"] == 1000 * record["token"] + 5
    assert env.counters()["protocol"] == 0


@cocotb.test()
async def test_retry_open_then_event(dut):
    """A retry open is followed in the next cycle by the re-sent frame's TX-done and response;
    the events wait behind the queued retry, which re-targets the slot through the session's
    table word, and the exchange ends COMPLETE with one re-send."""
    env = await setup(dut)
    env.open(9, 1, retries_left=2)
    env.txd(9, 1, 0x40, status=TXS_NO_ACK, delay=1)
    await env.wait_for(lambda: len(env.outcomes) == 1, what="retry outcome")
    assert env.outcomes[0]["kind"] == OUT_RETRY
    env.frame(0x41, MEAS_TX, 4100)
    env.frame(0x42, MEAS_DONE, 4200)
    env.open(9, 2, retry=1, retries_left=1)
    env.txd(9, 2, 0x41, delay=1)
    env.rx(9, 2, 0x42, delay=1)
    await env.wait_for(lambda: len(env.records) == 1 and env.credits == 1, what="record")
    record = env.records[0]
    env.log.info("expected: COMPLETE, token 2, one re-send, t1 4100, t4 4200; seen: %s token %d "
                 "retries %d t1 %d t4 %d", record["status"], record["token"], record["retries"],
                 record["t1"], record["t4"])
    assert record["status"] == "COMPLETE" and record["token"] == 2 and record["retries"] == 1
    assert record["t1"] == 4100 and record["t4"] == 4200
    assert env.counters()["protocol"] == 0 and env.counters()["out_of_order"] == 0


# Ranging-integrity causes and the RTT floor answer

async def start_burst(env, session, token, exchanges, avg_slot, tag, burst_seq=0):
    env.open(session, token, role=1, exchanges=exchanges, avg_slot=avg_slot, burst_seq=burst_seq)
    env.txd(session, token, tag, status=TXS_ACKED, delay=2)
    await env.wait_for(lambda: not [e for _, e in env.txd_queue if e["session"] == session],
                       what=f"burst request of session {session}")
    await env.idle(10)


def peer_frame(env, session, token, rx_tag, tx_tag, t2, t3, causes=0, fu=None, cfo=0):
    env.frame(rx_tag, MEAS_DONE, t2, cfo=cfo, integrity=causes)
    env.frame(tx_tag, MEAS_TX, t3)
    env.rx(session, token, rx_tag, kind=RXK_FRAME, fu=fu, delay=1)
    env.txd(session, token, tx_tag, kind=TXK_ACK, status=TXS_SENT, delay=3)


@cocotb.test()
async def test_responder_causes(dut):
    """Causes 1 to 3 of a responder's RX answer reach its record, and nothing else does."""
    env = await setup(dut)
    # RX causes, TX causes, RX status, expected record causes
    cases = [(0b001, 0b000, MEAS_DONE, 0b001),
             (0b110, 0b111, MEAS_DONE, 0b110),
             (0b111, 0b000, MEAS_DONE, 0b111),
             (0b000, 0b101, MEAS_DONE, 0b000),
             (0b101, 0b000, MEAS_DROP_INCMP, 0b000),
             (0b010, 0b000, MEAS_DONE, 0b010)]
    for index, (rx_causes, tx_causes, rx_status, want) in enumerate(cases):
        session, token = 4 + index % 2, 10 + index
        tx_tag, rx_tag = 0x20 + 2 * index, 0x21 + 2 * index
        burst_seq = 0xF000 | (0x123 * (index + 1))
        env.open(session, token, burst_seq=burst_seq)
        env.frame(tx_tag, MEAS_TX, 100 + index, integrity=tx_causes)
        env.frame(rx_tag, rx_status, 900 + index if rx_status == MEAS_DONE else 0,
                  integrity=rx_causes)
        env.txd(session, token, tx_tag, delay=3)
        env.rx(session, token, rx_tag, delay=6)
        await env.wait_for(lambda: len(env.records) == index + 1 and env.credits == index + 1,
                           what=f"record {index}")
        record = env.records[-1]
        env.log.info(f"exchange {index}: RX causes {rx_causes:03b}, TX causes {tx_causes:03b}, "
                     f"expected {want:04b}, record {record['integrity']:04b} "
                     f"({record['status']}, burst_seq {record['burst_seq']:03x})")
        assert record["token"] == token
        assert record["integrity"] == want, record
        assert record["burst_seq"] == burst_seq & 0xFFF, record
    assert not env.avgs
    assert all(o["kind"] == OUT_NEXT for o in env.outcomes)


@cocotb.test()
async def test_initiator_causes(dut):
    """An initiator exchange carries the causes of its peer frame's answer (t2) to the averaging
    unit and, with the floor flag in bit 3, to its record."""
    env = await setup(dut)
    session = 21
    causes = [0b011, 0b000, 0b100, 0b111]
    flags = [0, 1, 1, 0]
    t2s = [40_000 * (index + 1) for index in range(4)]
    env.floor_rule = lambda item: flags[t2s.index(item["t2"])] if item["t2"] in t2s else 0
    await start_burst(env, session, 70, exchanges=4, avg_slot=5, tag=0x10, burst_seq=0x4321)
    peer = {}
    for index in range(4):
        token = 130 + index
        peer[token] = (token, 3_000 * (index + 1), 3_000 * (index + 1) + 700)
        fu = peer[token - 1] if index > 0 else None
        peer_frame(env, session, token, 0x30 + 2 * index, 0x31 + 2 * index, t2s[index],
                   t2s[index] + 300, causes=causes[index], fu=fu, cfo=-77)
        await env.wait_for(lambda: sum(o["kind"] == OUT_NEXT for o in env.outcomes) == index + 1,
                           what=f"local outcome {index}")
        await env.idle(10)
    env.close(session)
    env.rx(session, 134, 0x40, kind=RXK_REPORT, fu=peer[133], delay=5)
    await env.wait_for(lambda: env.credits == 2, what="burst end")
    assert len(env.records) == 4 and len(env.avgs) == 4
    for index, t2 in enumerate(t2s):
        record = [r for r in env.records if r["t2"] == t2][0]
        item = [a for a in env.avgs if a["t2"] == t2][0]
        env.log.info(f"exchange {index}: causes {causes[index]:03b} flag {flags[index]}, "
                     f"averaging {item['integrity']:04b}, record {record['integrity']:04b}, "
                     f"{record['status']}")
        assert item["integrity"] == causes[index]
        assert record["integrity"] == causes[index] | (flags[index] << 3)
        assert record["status"] == "COMPLETE" and record["burst_seq"] == 0x321
        assert item["cfo"] == -77 and item["stamps_valid"] == 1


@cocotb.test()
async def test_floor_before_record(dut):
    """Each averaged exchange goes to the averaging unit first, and its record waits for the
    floor answer, which is matched to the exchanges in transfer order."""
    env = await setup(dut)
    session = 23
    flags = {50_000: 1, 60_000: 0}
    env.floor_rule = lambda item: flags.get(item["t2"], 0)
    await start_burst(env, session, 5, exchanges=2, avg_slot=1, tag=0x50)
    env.hold_floor = True
    peer_frame(env, session, 40, 0x52, 0x53, 50_000, 50_400, causes=0b010)
    await env.wait_for(lambda: sum(o["kind"] == OUT_NEXT for o in env.outcomes) == 1,
                       what="first local outcome")
    peer_frame(env, session, 41, 0x54, 0x55, 60_000, 60_400, fu=(40, 1_000, 2_000))
    await env.wait_for(lambda: sum(o["kind"] == OUT_NEXT for o in env.outcomes) == 2,
                       what="second local outcome")
    env.close(session)
    env.rx(session, 42, 0x56, kind=RXK_REPORT, fu=(41, 3_000, 4_000), delay=3)
    await env.wait_for(lambda: len(env.avgs) == 2, what="both averaging transfers")
    await env.idle(300)
    env.log.info("expected: two averaging transfers, no record and no burst end while the floor "
                 "answers are held")
    env.log.info("seen: %d transfers, %d records, %d credits", len(env.avgs), len(env.records),
                 env.credits)
    assert not env.records and env.credits == 0
    assert not any(o["kind"] == OUT_BURST_END for o in env.outcomes)
    env.hold_floor = False
    await env.wait_for(lambda: env.credits == 2, what="burst end")
    assert [f["t2"] for f in env.floors] == [a["t2"] for a in env.avgs]
    for item in env.avgs:
        floor = [f for f in env.floors if f["t2"] == item["t2"]][0]
        record = [r for r in env.records if r["t2"] == item["t2"]][0]
        env.log.info(f"t2 {item['t2']}: averaging at {item['cycle']}, floor {floor['flag']} at "
                     f"{floor['floor_cycle']}, record {record['integrity']:04b} at "
                     f"{record['cycle']}")
        assert item["cycle"] < floor["floor_cycle"] < record["cycle"]
        assert record["integrity"] >> 3 == flags[item["t2"]]
        assert item["integrity"] >> 3 == 0
    assert [r["integrity"] for r in env.records] == [0b1010, 0b0000]
    end = [o for o in env.outcomes if o["kind"] == OUT_BURST_END][0]
    assert end["cycle"] > max(r["cycle"] for r in env.records)


@cocotb.test()
async def test_burst_end_after_records(dut):
    """With slow floor answers and a slow host, OUT_BURST_END still follows every record of the
    burst and the acceptance of each."""
    env = await setup(dut, accept_delay=(30, 60))
    env.floor_delay = (40, 90)
    env.floor_rule = lambda item: item["t2"] % 2
    session = 25
    await start_burst(env, session, 90, exchanges=3, avg_slot=6, tag=0x60)
    peer = {}
    for index in range(3):
        token = 200 + index
        peer[token] = (token, 11 * (index + 1), 13 * (index + 1))
        fu = peer[token - 1] if index > 0 else None
        peer_frame(env, session, token, 0x62 + 2 * index, 0x63 + 2 * index,
                   70_001 + 1_000 * index + index, 80_000 + index, fu=fu)
        await env.wait_for(lambda: sum(o["kind"] == OUT_NEXT for o in env.outcomes) == index + 1,
                           what=f"local outcome {index}")
    env.close(session)
    env.rx(session, 203, 0x70, kind=RXK_REPORT, fu=peer[202], delay=1)
    await env.wait_for(lambda: env.credits == 2, limit=40000, what="burst end")
    end = [o for o in env.outcomes if o["kind"] == OUT_BURST_END][0]
    env.log.info("expected: burst end after 3 records, 3 floor answers and 3 acceptances")
    env.log.info("seen: records at %s, floors at %s, accepted at %s, burst end at %d",
                 [r["cycle"] for r in env.records], [f["floor_cycle"] for f in env.floors],
                 env.accepts, end["cycle"])
    assert len(env.records) == 3 and len(env.floors) == 3 and len(env.accepts) == 3
    assert all(r["status"] == "COMPLETE" for r in env.records)
    assert end["cycle"] > max(r["cycle"] for r in env.records)
    assert end["cycle"] > max(env.accepts)
    for record in env.records:
        assert record["integrity"] == (record["t2"] % 2) << 3


@cocotb.test()
async def test_random_floor(dut):
    """Random initiator bursts with random causes, floor flags, floor delays and backpressure."""
    seed = cocotb.RANDOM_SEED
    env = await setup(dut, seed=seed, ready_prob=0.6, answer_delay=(2, 8), report_timeout=1500,
                      xchg_timeout=3000)
    rng = random.Random(seed + 23)
    env.floor_delay = (1, 40)
    causes = {}
    flags = {}
    env.floor_rule = lambda item: flags.get(item["t2"], 0)
    tags = iter(range(1, 1 << 20))
    burst_sizes = {}

    def tag():
        return next(tags) & 0xFF

    async def session_loop(session):
        peer_token = rng.randint(1, 255)
        burst_sizes[session] = []
        for number in range(2):
            exchanges = rng.randint(1, 5)
            burst_sizes[session].append(exchanges)
            await start_burst(env, session, rng.randint(1, 255), exchanges, session % 8, tag())
            previous = None
            for _ in range(exchanges):
                peer_token = peer_token % 255 + 1
                t2 = rng.getrandbits(48)
                causes[t2] = rng.randint(0, 7)
                flags[t2] = rng.randint(0, 1)
                fu = previous if previous is not None and rng.random() < 0.8 else None
                peer_frame(env, session, peer_token, tag(), tag(), t2,
                           (t2 + rng.randint(100, 5000)) & MASK48, causes=causes[t2], fu=fu)
                previous = (peer_token, rng.getrandbits(48), rng.getrandbits(48))
                await ClockCycles(dut.clk, rng.randint(20, 80))
            await env.wait_for(lambda: not [e for _, e in env.rx_queue if e["session"] == session],
                               what="last peer frame")
            env.close(session)
            await env.wait_for(lambda: not env.close_pending(session), what="close")
            if rng.random() < 0.7:
                env.rx(session, previous[0], tag(), kind=RXK_REPORT, fu=previous,
                       delay=rng.randint(1, 30))
            await env.wait_for(lambda: sum(o["session"] == session and o["kind"] == OUT_BURST_END
                                           for o in env.outcomes) == number + 1,
                               limit=40000, what=f"burst end of session {session}")
            await ClockCycles(dut.clk, rng.randint(1, 40))

    tasks = [cocotb.start_soon(session_loop(session)) for session in range(40, 43)]
    for task in tasks:
        await task
    await env.wait_for(lambda: env.credits == 2 * 2 * 3, what="credits")
    total = sum(sum(sizes) for sizes in burst_sizes.values())
    env.log.info("expected: %d exchanges, each averaged, answered and recorded in that order",
                 total)
    env.log.info("seen: %d transfers, %d floor answers, %d records", len(env.avgs),
                 len(env.floors), len(env.records))
    assert len(env.avgs) == len(env.floors) == len(env.records) == total
    assert [f["t2"] for f in env.floors] == [a["t2"] for a in env.avgs]
    for record in env.records:
        item = [a for a in env.avgs if a["t2"] == record["t2"]][0]
        floor = [f for f in env.floors if f["t2"] == record["t2"]][0]
        assert item["session"] == record["session"]
        assert item["integrity"] == causes[record["t2"]]
        assert record["integrity"] == causes[record["t2"]] | (flags[record["t2"]] << 3), record
        assert item["cycle"] < floor["floor_cycle"] < record["cycle"]
    for session, sizes in burst_sizes.items():
        ends = [o["cycle"] for o in env.outcomes
                if o["session"] == session and o["kind"] == OUT_BURST_END]
        cycles = sorted(r["cycle"] for r in env.records if r["session"] == session)
        for number, end in enumerate(ends):
            before = sum(1 for cycle in cycles if cycle < end)
            assert before == sum(sizes[:number + 1]), (session, number, before, sizes)
    env.log.info("floor flags set on %d of %d records", sum(r["integrity"] >> 3 for r in env.records),
                 len(env.records))


@cocotb.test()
async def test_timeout_no_causes(dut):
    """A slot that times out without its RX answer reports no causes, though its data words
    still hold those of the slot's previous exchange."""
    env = await setup(dut, xchg_timeout=300)
    env.open(6, 1)
    env.frame(0x10, MEAS_TX, 100)
    env.frame(0x11, MEAS_DONE, 900, integrity=0b111)
    env.txd(6, 1, 0x10, delay=2)
    env.rx(6, 1, 0x11, delay=4)
    await env.wait_for(lambda: len(env.records) == 1 and env.credits == 1, what="first record")
    env.open(6, 2)
    env.frame(0x12, MEAS_TX, 200)
    env.txd(6, 2, 0x12, delay=2)
    await env.wait_for(lambda: len(env.records) == 2 and env.credits == 2, what="timeout record")
    first, second = env.records
    env.log.info(f"expected: causes 0111 then 0000 (TIMEOUT), seen: {first['integrity']:04b} "
                 f"({first['status']}) then {second['integrity']:04b} ({second['status']})")
    assert first["status"] == "COMPLETE" and first["integrity"] == 0b111
    assert second["status"] == "TIMEOUT" and second["integrity"] == 0 and second["toa_valid"] == 0


@cocotb.test()
async def test_longest_tick_wrap(dut):
    """With a timeout of 2^23 cycles or more the tick is the longest (2^17 cycles). A slot
    stamped at tick 127 must not expire when the cycle counter carries into its top bit."""
    timeout = (1 << 23) + 1000
    env = await setup(dut, xchg_timeout=timeout)
    counter = dut.u_dut.u_sweep.now
    start = (1 << 24) - 300
    counter.value = start
    await ClockCycles(dut.clk, 1)
    env.log.info("cycle counter set to %#x, 300 cycles before it carries into bit 24", start)
    env.open(7, 1)
    env.frame(0x30, MEAS_TX, 111)
    env.frame(0x31, MEAS_DONE, 222)
    await ClockCycles(dut.clk, 2000)
    env.log.info("cycle counter now %#x, records so far %d", int(counter.value), len(env.records))
    assert not env.records, env.records
    env.txd(7, 1, 0x30, delay=1)
    env.rx(7, 1, 0x31, delay=2)
    await env.wait_for(lambda: len(env.records) == 1 and env.credits == 1, what="record")
    record = env.records[0]
    env.log.info("expected: COMPLETE, seen: %s", record["status"])
    assert record["status"] == "COMPLETE" and record["t1"] == 111 and record["t4"] == 222


@cocotb.test()
async def test_mac_ports_alternate(dut):
    """With TX-done and RX events waiting on both ports, the matcher takes them in turn."""
    env = await setup(dut)
    sessions = list(range(20, 26))
    for index, session in enumerate(sessions):
        env.open(session, 1)
        env.frame(0x20 + 2 * index, MEAS_TX, 1000 + index)
        env.frame(0x21 + 2 * index, MEAS_DONE, 2000 + index)
    await env.wait_for(lambda: not env.opens, what="opens")
    await env.idle(40)
    for index, session in enumerate(sessions):
        env.txd(session, 1, 0x20 + 2 * index)
        env.rx(session, 1, 0x21 + 2 * index)

    # Record which port each taken event came from while both ports waited
    taken = []

    async def watch():
        while True:
            await ReadOnly()
            both = int(dut.txd_valid.value) and int(dut.rx_valid.value)
            if int(dut.txd_valid.value) and int(dut.txd_ready.value):
                taken.append(("txd", both))
            if int(dut.rx_valid.value) and int(dut.rx_ready.value):
                taken.append(("rx", both))
            await FallingEdge(dut.clk)

    watcher = cocotb.start_soon(watch())
    await env.wait_for(lambda: len(env.records) == len(sessions), what="records")
    watcher.cancel()
    dut._log.info("ports taken in order: %s", " ".join(port for port, _ in taken))
    contested = [port for port, both in taken if both]
    assert len(contested) >= 6, f"only {len(contested)} events met a waiting event on the other port"
    for first, second in zip(contested, contested[1:]):
        assert first != second, f"port {first} taken twice in a row while both waited: {contested}"
    assert [r["status"] for r in env.records] == ["COMPLETE"] * len(sessions)


@cocotb.test()
async def test_abort_meets_held_retry_outcome(dut):
    """An abort that ends a slot whose re-send outcome is waiting on a low out_ready leaves the
    presented outcome as it was until it is taken."""
    env = await setup(dut, ready_prob=0.0)
    env.open(7, 1, retries_left=1)
    env.txd(7, 1, 0x30, status=TXS_NO_ACK, delay=2)
    await env.wait_for(lambda: int(dut.out_valid.value) == 1, what="re-send outcome")
    assert int(dut.out_kind.value) == OUT_RETRY
    env.abort(7)
    shown = set()
    for _ in range(60):
        await FallingEdge(dut.clk)
        if int(dut.out_valid.value):
            shown.add(int(dut.out_kind.value))
    env.log.info("outcome kinds shown while out_ready was low: %s", sorted(shown))
    assert shown == {OUT_RETRY}, f"outcome kinds {sorted(shown)} while held"
    env.ready_prob = 1.0
    await env.wait_for(lambda: len(env.outcomes) == 1 and len(env.records) == 1, what="delivery")
    assert env.outcomes[0]["kind"] == OUT_RETRY and env.outcomes[0]["token"] == 1
    assert env.records[0]["status"] == "ABORTED"


@cocotb.test()
async def test_frame_ends_older_with_claim_out(dut):
    """Pipeline model case: a third frame ends the older open exchange while that exchange's
    RX claim is still out, then needs its lane. The frame waits until the lane's cancel has
    left and its record has gone, and only then claims its own RX tag in that lane."""
    env = await setup(dut, report_timeout=4000)
    session = 61
    env.open(session, 1, role=1, exchanges=3, avg_slot=1)
    env.txd(session, 1, 0x01, status=TXS_ACKED, delay=2)
    await env.idle(20)

    # Send frame 31, whose t2 never becomes ready, and leave it unacknowledged
    env.frame(0x40, MEAS_DONE, 31000, delay=100000)
    env.rx(session, 31, 0x40, kind=RXK_FRAME, delay=1)
    await env.wait_for(lambda: (0, 0x40) in join_requests(env, 0), what="RX claim of frame 31")

    # Send frames 32 and 33 without follow-ups, so that two exchanges are open at frame 33
    stamps = {32: (32, 7 * 32, 9 * 32), 33: (33, 7 * 33, 9 * 33)}
    for token, rx_tag, tx_tag in [(32, 0x42, 0x43), (33, 0x44, 0x45)]:
        env.frame(rx_tag, MEAS_DONE, 1000 * token)
        env.frame(tx_tag, MEAS_TX, 1000 * token + 50)
        env.rx(session, token, rx_tag, kind=RXK_FRAME, delay=1)
        env.txd(session, token, tx_tag, kind=TXK_ACK, status=TXS_SENT, delay=3)
        await env.idle(30)

    # Send both follow-ups, the last after the close
    await env.wait_for(lambda: sum(o["kind"] == OUT_NEXT for o in env.outcomes) == 3,
                       what="three local outcomes")
    env.rx(session, 34, 0x50, kind=RXK_REPORT, fu=stamps[32], delay=2)
    env.close(session)
    env.rx(session, 35, 0x52, kind=RXK_REPORT, fu=stamps[33], delay=8)
    await env.wait_for(lambda: env.credits == 2, what="burst end")

    # Check the claim order in the lane and the records
    lane = [item for item in join_requests(env, 0) if item[0] != 1]
    status = {r["token"]: r["status"] for r in env.records}
    env.log.info("expected: RX claim 0x40, its cancel, then the RX claim 0x44 in slot 0, and "
                 "records 31 NO_REPORT, 32 and 33 COMPLETE")
    env.log.info("seen: slot 0 requests %s, records %s", lane, status)
    assert lane == [(0, 0x40), (JOIN_CANCEL, 0x40), (0, 0x44)], lane
    assert status == {31: "NO_REPORT", 32: "COMPLETE", 33: "COMPLETE"}, status
    assert len(env.avgs) == 3
    assert env.counters()["join_unmatched"] == 0


@cocotb.test()
async def test_later_exchange_averaged_first(dut):
    """Pipeline model case: the burst's third exchange ends while the second still waits for its
    t2 answer, so the third goes to the averaging unit and the host first. Each record still
    follows its own transfer and carries the floor flag of that transfer's answer."""
    env = await setup(dut, report_timeout=600)
    session = 62
    flags = {31_000: 1, 32_000: 0, 33_000: 1}
    env.floor_rule = lambda item: flags.get(item["t2"], 0)
    env.floor_delay = (5, 30)
    await start_burst(env, session, 9, exchanges=3, avg_slot=2, tag=0x08)

    # Send frame 31 and wait for its local outcome
    peer_frame(env, session, 31, 0x40, 0x41, 31_000, 31_050)
    await env.wait_for(lambda: sum(o["kind"] == OUT_NEXT for o in env.outcomes) == 1,
                       what="local outcome of 31")

    # Send frame 32 with the follow-up of 31, its t2 answer held back
    env.frame(0x42, MEAS_DONE, 32_000, delay=800)
    env.frame(0x43, MEAS_TX, 32_050)
    env.rx(session, 32, 0x42, kind=RXK_FRAME, fu=(31, 1_100, 1_900), delay=1)
    env.txd(session, 32, 0x43, kind=TXK_ACK, status=TXS_SENT, delay=3)
    await env.idle(40)

    # Send frame 33 without a follow-up, close, and report 33 at once
    peer_frame(env, session, 33, 0x44, 0x45, 33_000, 33_050)
    await env.wait_for(lambda: sum(o["kind"] == OUT_NEXT for o in env.outcomes) == 2,
                       what="local outcome of 33")
    env.close(session)
    env.rx(session, 34, 0x50, kind=RXK_REPORT, fu=(33, 3_100, 3_900), delay=2)
    await env.wait_for(lambda: env.credits == 2, limit=40000, what="burst end")

    # Check the order of the transfers and each record against its own answer
    order = [item["t2"] for item in env.avgs]
    status = {r["token"]: r["status"] for r in env.records}
    env.log.info("expected: transfers 31000 33000 32000, records 31 and 33 COMPLETE, 32 NO_REPORT")
    env.log.info("seen: transfers %s, floor answers %s, records %s", order,
                 [(f["t2"], f["flag"]) for f in env.floors], status)
    assert order == [31_000, 33_000, 32_000], order
    assert status == {31: "COMPLETE", 32: "NO_REPORT", 33: "COMPLETE"}, status
    assert [f["t2"] for f in env.floors] == order
    for item in env.avgs:
        floor = [f for f in env.floors if f["t2"] == item["t2"]][0]
        record = [r for r in env.records if r["t2"] == item["t2"]][0]
        env.log.info(f"t2 {item['t2']}: averaging at {item['cycle']}, floor {floor['flag']} at "
                     f"{floor['floor_cycle']}, record {record['integrity']:04b} at "
                     f"{record['cycle']}")
        assert item["cycle"] < floor["floor_cycle"] < record["cycle"]
        assert record["integrity"] >> 3 == flags[item["t2"]], record
    end = [o for o in env.outcomes if o["kind"] == OUT_BURST_END][0]
    assert end["cycle"] > max(r["cycle"] for r in env.records)
    assert end["cycle"] > max(env.accepts)


@cocotb.test()
async def test_records_after_both_answers(dut):
    """Pipeline model case: the second exchange goes to the averaging unit first, and both floor
    answers are in before the next record is chosen. The records then leave lowest slot first,
    against the transfer order, and each still carries the flag of its own transfer's answer."""
    env = await setup(dut)
    session = 63
    flags = {41_000: 0, 42_000: 1}
    env.floor_rule = lambda item: flags.get(item["t2"], 0)
    env.floor_delay = (1, 1)
    await start_burst(env, session, 12, exchanges=2, avg_slot=4, tag=0x18)

    # Send frame 41 with its t2 answer held back, then frame 42 with the follow-up of 41
    late = 400
    env.frame(0x60, MEAS_DONE, 41_000, delay=late)
    env.frame(0x61, MEAS_TX, 41_050)
    start = env.cycle
    env.rx(session, 41, 0x60, kind=RXK_FRAME, delay=1)
    env.txd(session, 41, 0x61, kind=TXK_ACK, status=TXS_SENT, delay=3)
    await env.idle(30)
    peer_frame(env, session, 42, 0x62, 0x63, 42_000, 42_050, fu=(41, 1_200, 1_800))
    await env.wait_for(lambda: sum(o["kind"] == OUT_NEXT for o in env.outcomes) == 1,
                       what="local outcome of 42")

    # Hold every port, end 42 with its report and let 41's t2 answer end 41
    env.ready_prob = 0.0
    env.close(session)
    env.rx(session, 43, 0x64, kind=RXK_REPORT, fu=(42, 2_200, 2_800), delay=2)
    await env.wait_for(lambda: int(dut.avg_valid.value) == 1, what="transfer of 42 presented")
    while env.cycle < start + late + 60:
        await env.idle(10)
    env.log.info("releasing the ports at cycle %d", env.cycle)
    env.ready_prob = 1.0
    await env.wait_for(lambda: env.credits == 2, limit=40000, what="burst end")

    # Check each record against its own answer
    transfers = [item["t2"] for item in env.avgs]
    records = [record["t2"] for record in env.records]
    env.log.info("expected: transfers 42000 41000, records 41000 42000, flags 0 and 1")
    env.log.info("seen: transfers %s, floor answers %s, records %s", transfers,
                 [(f["t2"], f["flag"], f["floor_cycle"]) for f in env.floors],
                 [(r["t2"], r["integrity"], r["cycle"]) for r in env.records])
    assert transfers == [42_000, 41_000], transfers
    assert records == [41_000, 42_000], records
    assert [f["t2"] for f in env.floors] == transfers
    assert min(r["cycle"] for r in env.records) > max(f["floor_cycle"] for f in env.floors)
    for record in env.records:
        assert record["status"] == "COMPLETE", record
        assert record["integrity"] >> 3 == flags[record["t2"]], record
    end = [o for o in env.outcomes if o["kind"] == OUT_BURST_END][0]
    assert end["cycle"] > max(env.accepts)


@cocotb.test()
async def test_two_acks_before_frames(dut):
    """The TX-done events of two acknowledgments of one burst overtake both frames."""
    env = await setup(dut)
    session = 52
    env.open(session, 8, role=1, exchanges=3, avg_slot=2)
    env.txd(session, 8, 0x30, status=TXS_ACKED, delay=2)
    await env.idle(30)

    # Queue both acknowledgments ahead of both frames
    env.frame(0x32, MEAS_DONE, 1000)
    env.frame(0x33, MEAS_TX, 1500)
    env.frame(0x34, MEAS_DONE, 3000)
    env.frame(0x35, MEAS_TX, 3500)
    env.txd(session, 70, 0x33, kind=TXK_ACK, status=TXS_SENT, delay=0)
    env.txd(session, 71, 0x35, kind=TXK_ACK, status=TXS_SENT, delay=1)
    env.rx(session, 70, 0x32, kind=RXK_FRAME, delay=12)
    env.rx(session, 71, 0x34, kind=RXK_FRAME, fu=(70, 400, 2400), delay=14)
    await env.wait_for(lambda: sum(o["kind"] == OUT_NEXT for o in env.outcomes) == 2,
                       what="two local outcomes")
    dut._log.info("both frames found their acknowledgments")

    # Report the second exchange after the close
    env.close(session)
    env.rx(session, 72, 0x36, kind=RXK_REPORT, fu=(71, 2600, 4400), delay=10)
    await env.wait_for(lambda: env.credits == 2, what="burst end")
    records = {r["token"]: r for r in env.records}
    assert sorted(records) == [70, 71], records
    assert records[70]["status"] == "COMPLETE" and records[70]["t3"] == 1500
    assert records[71]["status"] == "COMPLETE" and records[71]["t3"] == 3500
    assert records[70]["t2"] == 1000 and records[71]["t2"] == 3000
    assert all(item["stamps_valid"] == 1 for item in env.avgs)
    assert env.counters()["out_of_order"] == 0


# Pipeline hazards of one burst and one session (review findings C1 and C2)

class Burst:
    """One initiator burst of a session, with the peer's frames and follow-ups."""

    def __init__(self, env, tags, session, token, exchanges, avg_slot=0):
        self.env = env
        self.tags = tags
        self.session = session
        self.token = token
        self.exchanges = exchanges
        self.avg_slot = avg_slot
        self.frames = {}

    async def start(self):
        env = self.env
        env.open(self.session, self.token, role=1, exchanges=self.exchanges,
                 avg_slot=self.avg_slot)
        env.txd(self.session, self.token, self.tags(), status=TXS_ACKED, delay=2)
        await env.wait_for(lambda: not [e for _, e in env.txd_queue
                                        if e["session"] == self.session],
                           what=f"burst request of session {self.session}")
        await env.idle(10)

    def stamps(self, token):
        return (token, 1_000 * self.session + 7 * token + 1, 1_000 * self.session + 9 * token + 2)

    def t2(self, token):
        return 1_000_000 * (self.session + 1) + 1_000 * token

    def frame(self, token, fu_token=None, t2_delay=0):
        env = self.env
        rx_tag, tx_tag = self.tags(), self.tags()
        env.frame(rx_tag, MEAS_DONE, self.t2(token), delay=t2_delay)
        env.frame(tx_tag, MEAS_TX, self.t2(token) + 300)
        fu = self.stamps(fu_token) if fu_token is not None else None
        env.rx(self.session, token, rx_tag, kind=RXK_FRAME, fu=fu, delay=1)
        env.txd(self.session, token, tx_tag, kind=TXK_ACK, status=TXS_SENT, delay=3)
        self.frames[token] = (rx_tag, tx_tag)
        return rx_tag, tx_tag

    def report(self, fu_token, delay=2):
        self.env.rx(self.session, fu_token % 255 + 1, self.tags(), kind=RXK_REPORT,
                    fu=self.stamps(fu_token), delay=delay)

    def local_outcomes(self):
        return len(outcomes_of(self.env, self.session, OUT_NEXT))

    async def wait_local(self, count):
        await self.env.wait_for(lambda: self.local_outcomes() >= count,
                                what=f"local outcome {count} of session {self.session}")

    def ends(self):
        return outcomes_of(self.env, self.session, OUT_BURST_END)

    def check(self, expected):
        """Compare the records of the given tokens with {token: status}; a COMPLETE record
        carries its follow-up, any other none."""
        mine = [r for r in records_of(self.env, self.session) if r["token"] in expected and
                r["t2"] // 1_000_000 == self.session + 1]
        seen = {record["token"]: record["status"] for record in mine}
        assert len(mine) == len(seen), f"session {self.session}: two records for one exchange"
        assert seen == expected, f"session {self.session}: records {seen}, expected {expected}"
        for record in mine:
            token = record["token"]
            assert record["t2"] == self.t2(token) and record["t3"] == self.t2(token) + 300, record
            if record["status"] == "COMPLETE":
                assert (record["t1"], record["t4"]) == self.stamps(token)[1:], record
            else:
                assert record["t1"] == 0 and record["t4"] == 0, record


async def everything_free(env, tags, sessions, first_token):
    """Run one burst on each of eight sessions at once, which needs all sixteen slots and all
    eight burst entries, so that a slot or entry left behind by an earlier case shows here."""
    before = env.counters()
    credits = env.credits
    bursts = [Burst(env, tags, session, first_token, exchanges=1, avg_slot=index)
              for index, session in enumerate(sessions)]
    for burst in bursts:
        env.open(burst.session, burst.token, role=1, exchanges=1, avg_slot=burst.avg_slot)
        env.txd(burst.session, burst.token, tags(), status=TXS_ACKED, delay=3)
    await env.wait_for(lambda: not env.txd_queue and not env.opens, what="eight burst requests")
    await env.idle(20)
    for burst in bursts:
        burst.frame(first_token + 10)
    for burst in bursts:
        await burst.wait_local(1)
    for burst in bursts:
        env.close(burst.session)
        burst.report(first_token + 10, delay=5)
    await env.wait_for(lambda: all(burst.ends() for burst in bursts) and
                       env.credits == credits + 16, limit=20000, what="eight burst ends")
    for burst in bursts:
        burst.check({first_token + 10: "COMPLETE"})
    no_change(env, before, "eight bursts at once")


@cocotb.test()
async def test_lanes_retire_back_to_back(dut):
    """Both lanes of a burst retire in consecutive cycles, after an abort, after their reports
    and after their report timeouts. The burst ends once, its two credits come back together,
    and afterwards eight bursts at once find every slot and burst entry free."""
    env = await setup(dut, report_timeout=600)
    tags = Tags()
    cases = [("abort", 0), ("abort", 1), ("report", 0), ("report", 1), ("report", 2),
             ("timeout", 0), ("timeout", 1)]
    for index, (ending, gap) in enumerate(cases):
        session = 1 + index
        burst = Burst(env, tags, session, 40, exchanges=2, avg_slot=index % 8)
        await burst.start()
        burst.frame(100)
        await burst.wait_local(1)
        burst.frame(101)
        await burst.wait_local(2)
        credits = len(env.credit_log)
        env.hold_accepts = True
        if ending == "abort":
            env.abort(session)
        else:
            env.close(session)
            if ending == "report":
                burst.report(100)
                burst.report(101, delay=4)
        await env.wait_for(lambda: len(records_of(env, session)) == 2, what="two lane records")
        await env.idle(10)
        assert len(env.credit_log) == credits, "credits came back before the records' acceptance"
        release_accepts(env, env.cycle + 2, gap)
        await env.wait_for(lambda: len(env.credit_log) > credits, what="burst credits")
        await env.idle(60)
        returned = env.credit_log[credits:]
        status = {"abort": "ABORTED", "report": "COMPLETE", "timeout": "NO_REPORT"}[ending]
        env.log.info("%s, acceptances %d cycles apart: expected two credits at once and %s burst "
                     "end; seen credits %s, burst ends %d", ending, gap + 1,
                     "no" if ending == "abort" else "one", returned, len(burst.ends()))
        assert [count for _, count in returned] == [2], returned
        assert len(burst.ends()) == (0 if ending == "abort" else 1)
        burst.check({100: status, 101: status})
    await everything_free(env, tags, list(range(8, 16)), 60)
    assert env.counters()["protocol"] == 0 and env.counters()["no_burst"] == 0


@cocotb.test()
async def test_lane_retire_beside_close(dut):
    """The last lane of a burst retires a few cycles before or after the scheduler's close. The
    burst ends exactly once with its two credits, and its entry can be taken again."""
    env = await setup(dut)
    tags = Tags()
    for index, offset in enumerate(range(-4, 7)):
        session = 1 + index % 6
        token = 20 + 4 * index
        burst = Burst(env, tags, session, token, exchanges=1, avg_slot=index % 8)
        await burst.start()
        burst.frame(token + 1)
        await burst.wait_local(burst.local_outcomes() + 1)
        env.hold_accepts = True
        burst.report(token + 1)
        await env.wait_for(lambda: any(r["token"] == token + 1 for r in records_of(env, session)),
                           what="lane record")
        await env.idle(6)
        credits = len(env.credit_log)
        ends = len(burst.ends())
        release = env.cycle + 6
        for cycle, step in sorted([(release, "accept"), (release + offset, "close")]):
            await until(env, cycle)
            if step == "accept":
                release_accepts(env, cycle)
            else:
                env.close(session)
        await env.wait_for(lambda: len(env.credit_log) > credits, what="burst credits")
        await env.idle(60)
        returned = env.credit_log[credits:]
        env.log.info("close %+d cycles from the acceptance: expected one burst end and two "
                     "credits, seen %d burst ends and credits %s", offset,
                     len(burst.ends()) - ends, returned)
        assert len(burst.ends()) == ends + 1 and [count for _, count in returned] == [2]
        record = [r for r in records_of(env, session) if r["token"] == token + 1][0]
        assert record["status"] == "COMPLETE"
    await everything_free(env, tags, list(range(8, 16)), 90)


@cocotb.test()
async def test_burst_retire_beside_open(dut):
    """With every slot and burst entry taken, a closed burst's lanes retire back to back and the
    scheduler opens the next burst 1 to 3 cycles after the credits; it must find both slots and
    the burst entry that were freed."""
    env = await setup(dut, xchg_timeout=1 << 20, report_timeout=1 << 20)
    tags = Tags()
    occupants = [Burst(env, tags, session, 30, exchanges=2, avg_slot=session)
                 for session in range(1, 8)]
    for burst in occupants:
        await burst.start()
    owner = Burst(env, tags, 0, 70, exchanges=2)
    for index, offset in enumerate([1, 2, 3]):
        owner.token = 70 + 4 * index
        await owner.start()
        first = owner.token + 1
        owner.frame(first)
        await owner.wait_local(2 * index + 1)
        owner.frame(first + 1)
        await owner.wait_local(2 * index + 2)
        env.hold_accepts = True
        env.close(owner.session)
        owner.report(first)
        owner.report(first + 1, delay=4)
        await env.wait_for(lambda: len(records_of(env, 0)) == 2 * index + 2, what="owner records")
        await env.idle(6)
        credits = len(env.credit_log)
        release_accepts(env, env.cycle + 2)
        await env.wait_for(lambda: len(env.credit_log) > credits, what="owner credits")
        await until(env, env.credit_log[-1][0] + offset)
        newcomer = Burst(env, tags, 8 + index, 50, exchanges=1)
        await newcomer.start()
        newcomer.frame(51)
        await newcomer.wait_local(1)
        env.close(newcomer.session)
        newcomer.report(51)
        await env.wait_for(lambda: newcomer.ends(), what="newcomer burst end")
        env.log.info("open %d cycles after the credits: expected no protocol count and a "
                     "COMPLETE exchange, seen protocol %d and %s", offset,
                     env.counters()["protocol"], [r["status"] for r in records_of(env, 8 + index)])
        newcomer.check({51: "COMPLETE"})
        assert len(owner.ends()) == index + 1
        assert env.counters()["protocol"] == 0
    for burst in occupants:
        env.close(burst.session)
    await env.wait_for(lambda: all(burst.ends() for burst in occupants), what="occupant ends")
    await env.idle(20)
    assert env.credits == 2 * (3 + 3 + 7)
    assert env.counters()["protocol"] == 0 and env.counters()["no_burst"] == 0


@cocotb.test()
async def test_eval_beside_lane_retire(dut):
    """One lane's exchange is evaluated to its local outcome a few cycles before or after the
    other lane of the same burst retires. The session's row must keep both updates: the next
    frame's follow-up completes the evaluated exchange and the frame takes the retired lane."""
    env = await setup(dut)
    tags = Tags()
    session = 5
    for index, offset in enumerate(range(-6, 9)):
        token = 10 + 5 * index
        burst = Burst(env, tags, session, token, exchanges=3, avg_slot=2)
        await burst.start()
        before = env.counters()
        local = burst.local_outcomes()
        older, newer, third = token + 1, token + 2, token + 3
        burst.frame(older)
        await burst.wait_local(local + 1)

        # Open the newer exchange with its answers held, then report the older one
        env.hold_answers = True
        rx_tag, tx_tag = burst.frame(newer)
        await env.wait_for(lambda: requested(env, rx_tag) and requested(env, tx_tag),
                           what="claims of the newer exchange")
        env.hold_accepts = True
        burst.report(older)
        await env.wait_for(lambda: any(r["token"] == older for r in records_of(env, session)),
                           what="older record")
        await env.idle(4)
        release = env.cycle + 6
        for cycle, step in sorted([(release, "answers"), (release + offset, "accept")]):
            await until(env, cycle)
            if step == "accept":
                release_accepts(env, cycle)
            else:
                env.hold_answers = False
        await burst.wait_local(local + 2)

        # The next frame reports the newer exchange and takes the older one's lane
        burst.frame(third, fu_token=newer)
        await burst.wait_local(local + 3)
        env.close(session)
        burst.report(third)
        await env.wait_for(lambda: len(burst.ends()) == index + 1, what="burst end")
        seen = {r["token"]: r["status"] for r in records_of(env, session)
                if r["token"] in (older, newer, third)}
        env.log.info("retirement %+d cycles from the answers: expected three COMPLETE, seen %s",
                     offset, seen)
        burst.check({older: "COMPLETE", newer: "COMPLETE", third: "COMPLETE"})
        no_change(env, before, f"retirement {offset:+d}")


@cocotb.test()
async def test_report_names_newer_candidate(dut):
    """Exchange 4 waits for a report that never comes, exchange 5 completes locally, and then
    the report for token 5 arrives: alone after the close, alone before it, or in the next
    frame. Exchange 5 ends COMPLETE with its report, exchange 4 ends NO_REPORT only after its
    report timeout, and nothing is discarded."""
    timeout = 1500
    env = await setup(dut, report_timeout=timeout)
    tags = Tags()
    for index, carrier in enumerate(["after close", "before close", "next frame", "older first"]):
        session = 1 + index
        burst = Burst(env, tags, session, 9, exchanges=3, avg_slot=index)
        await burst.start()
        before = env.counters()
        burst.frame(4)
        await burst.wait_local(1)
        last_four = last_answer(env, burst.frames[4])
        burst.frame(5)
        await burst.wait_local(2)
        expected = {4: "NO_REPORT", 5: "COMPLETE"}
        if carrier == "after close":
            env.close(session)
            burst.report(5)
        elif carrier == "before close":
            burst.report(5)
            await env.idle(40)
            env.close(session)
        elif carrier == "next frame":
            burst.frame(6, fu_token=5)
            await burst.wait_local(3)
            env.close(session)
            burst.report(6)
            expected[6] = "COMPLETE"
        else:
            burst.report(4)
            await env.idle(40)
            env.close(session)
            burst.report(5)
            expected[4] = "COMPLETE"
        reported = env.cycle
        await env.wait_for(lambda: any(r["token"] == 5 for r in records_of(env, session)),
                           what="record of exchange 5")
        five = [r for r in records_of(env, session) if r["token"] == 5][0]
        await env.wait_for(lambda: burst.ends(), limit=timeout + 4000, what="burst end")
        await env.idle(20)
        burst.check(expected)
        four = [r for r in records_of(env, session) if r["token"] == 4][0]
        env.log.info("report %s: expected 5 COMPLETE within 300 cycles and 4 %s; seen 5 %s after "
                     "%d cycles, 4 %s %d cycles after its last answer", carrier, expected[4],
                     five["status"], five["cycle"] - reported, four["status"],
                     four["cycle"] - last_four)
        assert five["cycle"] - reported < 300
        if expected[4] == "NO_REPORT":
            assert four["cycle"] > last_four + timeout, "exchange 4 ended before its timeout"
            assert four["cycle"] > five["cycle"]
        transfers = {item["t2"]: item["stamps_valid"] for item in env.avgs
                     if item["session"] == session}
        assert transfers == {burst.t2(token): int(status == "COMPLETE")
                             for token, status in expected.items()}, transfers
        no_change(env, before, f"report {carrier}")


@cocotb.test()
async def test_reports_late_one_missing(dut):
    """A burst of eight whose every report comes one exchange late in the next frame, the last
    after the close, with one report missing at the start, the middle, the end or last."""
    timeout = 2000
    env = await setup(dut, report_timeout=timeout)
    tags = Tags()
    for index, missing in enumerate([0, 3, 6, 7]):
        session = 1 + index
        burst = Burst(env, tags, session, 200, exchanges=8, avg_slot=index)
        await burst.start()
        before = env.counters()
        tokens = [101 + number for number in range(8)]
        for number, token in enumerate(tokens):
            follow = tokens[number - 1] if number > 0 and number - 1 != missing else None
            burst.frame(token, fu_token=follow)
            await burst.wait_local(number + 1)
            await env.idle(30)
        env.close(session)
        if missing != 7:
            burst.report(tokens[7])
        await env.wait_for(lambda: burst.ends(), limit=timeout + 6000, what="burst end")
        await env.idle(20)
        expected = {token: "COMPLETE" for token in tokens}
        expected[tokens[missing]] = "NO_REPORT"
        env.log.info("report of exchange %d missing: records %s", missing,
                     {r["token"]: r["status"] for r in records_of(env, session)})
        burst.check(expected)
        assert len([a for a in env.avgs if a["session"] == session]) == 8
        no_change(env, before, f"report {missing} missing")


@cocotb.test()
async def test_retire_beside_open(dut):
    """A responder slot retires beside an open of another session, from 4 cycles before the
    acceptance of its record to 6 after."""
    env = await setup(dut)
    await retire_beside_open(env, range(-4, 7))


@cocotb.test()
async def test_retire_beside_open_full(dut):
    """Every slot taken, seven by burst requests, and the scheduler's next open arrives 1 to 3
    cycles after the credit of the responder slot that retired."""
    env = await setup(dut, xchg_timeout=1 << 20)
    await retire_beside_open_full(env, [1, 2, 3], initiator=True)


@cocotb.test()
async def test_eval_beside_retire(dut):
    """A responder exchange is evaluated to its end beside the retirement of its session's
    previous slot, and the session's row keeps the result."""
    env = await setup(dut)
    await eval_beside_retire(env, range(-8, 9))


@cocotb.test()
async def test_timeout_under_flood(dut):
    """Every slot taken, fourteen by exchanges waiting for their reports, while two timeouts fall
    due and both MAC ports carry discarded events, half the RX events reports that read two
    candidates; each TIMEOUT record comes within the stated bound."""
    env = await setup(dut, report_timeout=1 << 20)
    tags = Tags(100)
    bursts = list(range(1, 8))
    await hold_reports(env, tags, bursts)
    for index, timeout in enumerate((100, 1000, 5000)):
        await timeout_under_flood(env, timeout, index, [8, 9], 10, report_session=bursts[0])
    await finish_reports(env, tags, bursts)


async def frame_waits_for_lane(env, tags, session, token):
    """Two exchanges wait for reports, and a third frame ends the older NO_REPORT and then
    waits for that lane, whose record the host has taken but not accepted."""
    burst = Burst(env, tags, session, token, exchanges=3, avg_slot=1)
    await burst.start()
    burst.frame(token + 1)
    await burst.wait_local(1)
    burst.frame(token + 2)
    await burst.wait_local(2)
    env.hold_accepts = True
    rx_tag, tx_tag = tags(), tags()
    third = token + 3
    env.frame(rx_tag, MEAS_DONE, burst.t2(third))
    env.frame(tx_tag, MEAS_TX, burst.t2(third) + 300)
    burst.frames[third] = (rx_tag, tx_tag)
    env.rx(session, third, rx_tag, kind=RXK_FRAME, delay=1)
    await env.wait_for(lambda: any(r["token"] == token + 1 for r in records_of(env, session)),
                       what="record of the older exchange")
    await env.idle(20)
    assert not requested(env, rx_tag), "the third frame claimed a lane that was not free"
    return burst, tx_tag


@cocotb.test()
async def test_ack_while_frame_waits(dut):
    """A peer frame waits for its lane, and the TX-done of our acknowledgment of it comes in the
    meantime. The exchange still claims that acknowledgment's t3 once it takes the lane."""
    env = await setup(dut)
    tags = Tags()
    session, token = 3, 30
    before = env.counters()
    burst, tx_tag = await frame_waits_for_lane(env, tags, session, token)
    third = token + 3
    env.txd(session, third, tx_tag, kind=TXK_ACK, status=TXS_SENT, delay=1)
    await env.idle(40)
    release_accepts(env, env.cycle + 2)
    await burst.wait_local(3)
    burst.report(token + 2)
    await env.idle(30)
    env.close(session)
    burst.report(third)
    await env.wait_for(lambda: burst.ends(), what="burst end")
    await env.idle(20)
    seen = {r["token"]: (r["status"], r["t3"]) for r in records_of(env, session)}
    env.log.info("expected: %d NO_REPORT, %d and %d COMPLETE, t3 of %d %d; seen %s", token + 1,
                 token + 2, third, third, burst.t2(third) + 300, seen)
    burst.check({token + 1: "NO_REPORT", token + 2: "COMPLETE", third: "COMPLETE"})
    no_change(env, before, "acknowledgment while the frame waits")


@cocotb.test()
async def test_close_while_frame_waits(dut):
    """A peer frame taken before the close waits for its lane while the scheduler closes the
    burst. The frame still opens its exchange, which ends with its report, and the burst ends
    after it."""
    env = await setup(dut)
    tags = Tags()
    session, token = 4, 40
    before = env.counters()
    burst, tx_tag = await frame_waits_for_lane(env, tags, session, token)
    third = token + 3
    env.close(session)
    await env.idle(40)
    release_accepts(env, env.cycle + 2)
    env.txd(session, third, tx_tag, kind=TXK_ACK, status=TXS_SENT, delay=4)
    await env.wait_for(lambda: burst.local_outcomes() == 3 or burst.ends(), what="third outcome")
    burst.report(token + 2)
    burst.report(third, delay=8)
    await env.wait_for(lambda: burst.ends(), what="burst end")
    await env.idle(20)
    seen = {r["token"]: r["status"] for r in records_of(env, session)}
    env.log.info("expected: %d NO_REPORT, %d and %d COMPLETE, no no_burst count; seen %s, "
                 "counters %s", token + 1, token + 2, third, seen, counter_change(env, before))
    burst.check({token + 1: "NO_REPORT", token + 2: "COMPLETE", third: "COMPLETE"})
    end = burst.ends()[0]
    assert end["cycle"] > max(r["cycle"] for r in records_of(env, session))
    no_change(env, before, "close while the frame waits")


@cocotb.test()
async def test_abort_while_frame_waits(dut):
    """A peer frame waits for its lane while the host aborts the session, and the scheduler opens
    a new burst of the session at once. The waiting frame is either recorded ABORTED in the old
    burst or discarded as no_burst, exactly once, and never lands in the new burst."""
    env = await setup(dut)
    tags = Tags()
    session, token = 5, 50
    before = env.counters()
    burst, tx_tag = await frame_waits_for_lane(env, tags, session, token)
    third = token + 3
    env.abort(session)
    await env.idle(40)
    release_accepts(env, env.cycle + 2)
    await env.wait_for(lambda: env.abort_done == 1, what="abort")
    env.log.info("abort done at cycle %d", env.cycle)
    fresh = Burst(env, tags, session, token + 10, exchanges=1, avg_slot=2)
    env.open(session, fresh.token, role=1, exchanges=1, avg_slot=2, burst_seq=9, gen=1)
    env.txd(session, fresh.token, tags(), status=TXS_ACKED, delay=1)
    await env.idle(40)
    fresh.frame(third + 10)
    await env.wait_for(lambda: any(o["token"] == third + 10 and o["kind"] == OUT_NEXT
                                   for o in env.outcomes), what="local outcome in the new burst")
    env.close(session)
    fresh.report(third + 10)
    await env.wait_for(lambda: fresh.ends(), what="new burst end")
    try:
        await env.wait_for(lambda: env.credits == 4, limit=2000, what="credits")
    except AssertionError:
        env.log.error("credits %s, records %s, outcomes %s, accepts %s, avgs %s, counters %s",
                      env.credit_log,
                      [(r["token"], r["status"], r["burst_seq"], r["cycle"]) for r in env.records],
                      [(o["token"], o["kind"], o["cycle"]) for o in env.outcomes], env.accepts,
                      [(a["t2"], a["cycle"]) for a in env.avgs], env.counters())
        raise
    await env.idle(20)
    change = counter_change(env, before)
    mine = [r for r in records_of(env, session) if r["token"] == third]
    env.log.info("expected: frame %d recorded ABORTED in burst 0 or counted no_burst, once; seen "
                 "records %s, counters %s", third,
                 [(r["status"], r["burst_seq"], r["t2"]) for r in mine], change)
    assert len(mine) + change["no_burst"] == 1, (mine, change)
    for record in mine:
        assert record["status"] == "ABORTED" and record["burst_seq"] == 0, record
    fresh.check({third + 10: "COMPLETE"})
    late = [r for r in records_of(env, session) if r["burst_seq"] == 9]
    assert [r["token"] for r in late] == [third + 10], late
    assert change["protocol"] == 0 and change["out_of_order"] == 0, change


async def reopen_while_aborted_lanes_retire(dut, hold):
    env = await setup(dut)
    tags = Tags()
    session = 6
    before = env.counters()
    old = Burst(env, tags, session, 20, exchanges=2, avg_slot=1)
    await old.start()
    old.frame(21)
    await old.wait_local(1)
    old.frame(22)
    await old.wait_local(2)
    if hold == "records":
        env.hold_records = True
    else:
        env.hold_accepts = True
    env.abort(session)
    await env.wait_for(lambda: env.abort_done == 1, what="abort")
    fresh = Burst(env, tags, session, 30, exchanges=1, avg_slot=2)
    env.open(session, 30, role=1, exchanges=1, avg_slot=2, burst_seq=9, gen=1)
    env.txd(session, 30, tags(), status=TXS_ACKED, delay=1)
    await env.idle(40)
    if hold == "records":
        env.hold_records = False
    fresh.frame(31)
    await env.wait_for(lambda: any(o["token"] == 31 for o in env.outcomes), what="new local outcome")
    release_accepts(env, env.cycle + 2)
    env.close(session)
    fresh.report(31)
    await env.wait_for(lambda: fresh.ends(), what="new burst end")
    await env.idle(200)
    env.log.info("expected: credits 2 and 2, records 21 and 22 ABORTED and 31 COMPLETE, one burst "
                 "end (token 30, generation 1); seen credits %s, records %s, burst ends %s",
                 env.credit_log, [(r["token"], r["status"], r["burst_seq"], r["cycle"])
                                  for r in records_of(env, session)],
                 [(o["token"], o["gen"], o["cycle"]) for o in old.ends()])
    assert [count for _, count in env.credit_log] == [2, 2], env.credit_log
    old.check({21: "ABORTED", 22: "ABORTED"})
    fresh.check({31: "COMPLETE"})
    assert [(o["token"], o["gen"]) for o in old.ends()] == [(30, 1)], old.ends()
    no_change(env, before, "re-open while aborted lanes retire")


@cocotb.test()
async def test_reopen_while_aborted_records_wait(dut):
    """The host aborts a burst whose two exchanges wait for reports, and the scheduler opens a
    new burst of the same session right after abort_ready, while the host holds off the aborted
    exchanges' records. Both bursts give back their two credits, only the new burst gives
    OUT_BURST_END, and it ends normally."""
    await reopen_while_aborted_lanes_retire(dut, "records")


@cocotb.test()
async def test_reopen_while_aborted_lanes_retire(dut):
    """As above, with the aborted records taken at once and their acceptance held off."""
    await reopen_while_aborted_lanes_retire(dut, "accepts")


@cocotb.test()
async def test_abort_while_frame_waits_alone(dut):
    """A peer frame waits for its lane while the host aborts the session, with no new burst
    after it. The burst's two credits come back once and it gives no OUT_BURST_END."""
    env = await setup(dut)
    tags = Tags()
    session, token = 7, 70
    before = env.counters()
    burst, _ = await frame_waits_for_lane(env, tags, session, token)
    env.abort(session)
    await env.idle(40)
    release_accepts(env, env.cycle + 2)
    await env.wait_for(lambda: env.abort_done == 1, what="abort")
    await env.idle(300)
    change = counter_change(env, before)
    env.log.info("expected: two credits once, no burst end; seen credits %s, burst ends %s, "
                 "records %s, counters %s", env.credit_log, burst.ends(),
                 [(r["token"], r["status"]) for r in records_of(env, session)], change)
    assert [count for _, count in env.credit_log] == [2], env.credit_log
    assert not burst.ends()
    mine = [r for r in records_of(env, session) if r["token"] == token + 3]
    assert len(mine) + change["no_burst"] == 1, (mine, change)


async def frame_waits_lanes_ended(env, tags, session, token):
    """Both lanes hold ended exchanges whose records the host has taken and not accepted, and
    the next peer frame waits for a lane with rx.ready low."""
    burst = Burst(env, tags, session, token, exchanges=24, avg_slot=1)
    await burst.start()
    burst.frame(token + 1)
    await burst.wait_local(1)
    env.hold_accepts = True
    burst.frame(token + 2, fu_token=token + 1)
    await burst.wait_local(2)
    burst.report(token + 2)
    ended = (token + 1, token + 2)
    await env.wait_for(lambda: len([r for r in records_of(env, session)
                                    if r["token"] in ended]) == 2, what="records of both lanes")
    await env.idle(10)
    rx_tag, _ = burst.frame(token + 3)
    await env.wait_for(lambda: int(env.core.frame_wait.value) == 1, limit=200,
                       what="frame in the frame register")
    await env.idle(20)
    assert not requested(env, rx_tag), "the frame claimed a lane that was not free"
    env.log.info("frame %d waits for a lane from cycle %d", token + 3, env.cycle)
    return burst, rx_tag


async def host_answered(env, kind, count, limit=100):
    """Wait for the abort or close answer, at most limit cycles."""
    start = env.cycle
    await env.wait_for(lambda: getattr(env, kind + "_done") >= count, limit=limit,
                       what=f"{kind} answer with acceptances held")
    env.log.info("%s answered after %d cycles", kind, env.cycle - start)


@cocotb.test()
async def test_abort_other_session_while_frame_waits(dut):
    """A peer frame waits for a lane whose record the host does not accept, as when the ring is
    stopped. An abort of an idle session and a close of another burst are answered while every
    acceptance is held, and the other burst ends. Once the host accepts again, the frame takes
    its lane and its burst ends with every record."""
    env = await setup(dut)
    tags = Tags()
    session, token = 3, 30
    idle_session, other = 9, 12
    other_burst = Burst(env, tags, other, 60, exchanges=2, avg_slot=2)
    await other_burst.start()
    before = env.counters()
    burst, rx_tag = await frame_waits_lanes_ended(env, tags, session, token)
    await env.idle(3000)
    env.abort(idle_session)
    await host_answered(env, "abort", 1)
    env.close(other)
    await host_answered(env, "close", 1)
    await env.wait_for(lambda: other_burst.ends(), limit=300, what="end of the other burst")
    assert int(env.core.frame_wait.value) == 1 and not requested(env, rx_tag)
    release_accepts(env, env.cycle + 2)
    await burst.wait_local(3)
    env.close(session)
    burst.report(token + 3)
    await env.wait_for(lambda: burst.ends(), what="burst end")
    await env.idle(20)
    seen = {r["token"]: r["status"] for r in records_of(env, session)}
    env.log.info("expected: %d to %d COMPLETE; seen %s", token + 1, token + 3, seen)
    burst.check({token + 1: "COMPLETE", token + 2: "COMPLETE", token + 3: "COMPLETE"})
    assert burst.ends()[0]["cycle"] > max(r["cycle"] for r in records_of(env, session))
    no_change(env, before, "abort and close of other sessions while a frame waits")


@cocotb.test()
async def test_close_while_frame_waits_held(dut):
    """A peer frame waits for a lane while the host accepts no record, and the scheduler closes
    the frame's own burst. The close is answered at once, the burst does not end while the
    frame waits, and once the host accepts again the frame opens its exchange and the burst
    ends after its record."""
    env = await setup(dut)
    tags = Tags()
    session, token = 4, 40
    before = env.counters()
    burst, rx_tag = await frame_waits_lanes_ended(env, tags, session, token)
    credits = env.credits
    env.close(session)
    await host_answered(env, "close", 1)
    await env.idle(300)
    env.log.info("closed while the frame waits: expected no burst end, no credit and no claim; "
                 "seen ends %s, credits %d, claim %s", burst.ends(), env.credits - credits,
                 requested(env, rx_tag))
    assert not burst.ends() and env.credits == credits and not requested(env, rx_tag)
    release_accepts(env, env.cycle + 2)
    await burst.wait_local(3)
    burst.report(token + 3)
    await env.wait_for(lambda: burst.ends() and env.credits == credits + 2, what="burst end")
    await env.idle(20)
    seen = {r["token"]: r["status"] for r in records_of(env, session)}
    env.log.info("expected: %d to %d COMPLETE, burst end last; seen %s, end at %d", token + 1,
                 token + 3, seen, burst.ends()[0]["cycle"])
    burst.check({token + 1: "COMPLETE", token + 2: "COMPLETE", token + 3: "COMPLETE"})
    assert burst.ends()[0]["cycle"] > max(r["cycle"] for r in records_of(env, session))
    no_change(env, before, "close while the frame waits, acceptances held")


@cocotb.test()
async def test_abort_own_session_while_frame_waits_held(dut):
    """A peer frame waits for a lane while the host accepts no record, and the host aborts the
    frame's own session. The abort is answered at once and discards the frame, counted once as
    no_burst. A new burst of the session, opened before any record is accepted, never takes
    the frame, and the aborted burst gives back its credits with no OUT_BURST_END."""
    env = await setup(dut)
    tags = Tags()
    session, token = 5, 50
    before = env.counters()
    burst, rx_tag = await frame_waits_lanes_ended(env, tags, session, token)
    env.abort(session)
    await host_answered(env, "abort", 1)
    await env.idle(20)
    change = counter_change(env, before)
    env.log.info("aborted while the frame waits: expected the frame discarded as no_burst; seen "
                 "frame register %d, counters %s", int(env.core.frame_wait.value), change)
    assert int(env.core.frame_wait.value) == 0 and change["no_burst"] == 1, change
    fresh = Burst(env, tags, session, token + 10, exchanges=1, avg_slot=2)
    env.open(session, fresh.token, role=1, exchanges=1, avg_slot=2, burst_seq=9, gen=1)
    env.txd(session, fresh.token, tags(), status=TXS_ACKED, delay=1)
    await env.idle(40)
    fresh.frame(token + 13)
    await env.wait_for(lambda: any(o["token"] == token + 13 and o["kind"] == OUT_NEXT
                                   for o in env.outcomes), what="local outcome in the new burst")
    release_accepts(env, env.cycle + 2)
    env.close(session)
    fresh.report(token + 13)
    await env.wait_for(lambda: fresh.ends() and env.credits == 4, what="new burst end")
    await env.idle(200)
    change = counter_change(env, before)
    seen = [(r["token"], r["status"], r["burst_seq"]) for r in records_of(env, session)]
    env.log.info("expected: %d and %d COMPLETE in burst 0, %d COMPLETE in burst 9, one burst end "
                 "(generation 1), credits 2 and 2; seen records %s, ends %s, credits %s, "
                 "counters %s", token + 1, token + 2, token + 13, seen,
                 [(o["token"], o["gen"]) for o in fresh.ends()], env.credit_log, change)
    assert not requested(env, rx_tag), "the discarded frame claimed its tag"
    assert not [r for r in records_of(env, session) if r["token"] == token + 3], seen
    burst.check({token + 1: "COMPLETE", token + 2: "COMPLETE"})
    fresh.check({token + 13: "COMPLETE"})
    assert [(o["token"], o["gen"]) for o in fresh.ends()] == [(fresh.token, 1)]
    assert [count for _, count in env.credit_log] == [2, 2], env.credit_log
    assert change["no_burst"] == 1 and sum(change.values()) == 1, change


@cocotb.test()
async def test_ack_names_newer_candidate(dut):
    """Exchange 4 waits for its report while the TX-done of our acknowledgment of frame 5 comes
    after frame 5, or before it. The acknowledgment joins exchange 5, the newer of the two, which
    completes with its report; exchange 4 ends NO_REPORT after its timeout."""
    timeout = 1200
    env = await setup(dut, report_timeout=timeout)
    tags = Tags()
    for index, ack_first in enumerate([False, True]):
        session = 10 + index
        burst = Burst(env, tags, session, 9, exchanges=2, avg_slot=index)
        await burst.start()
        before = env.counters()
        burst.frame(4)
        await burst.wait_local(1)
        rx_tag, tx_tag = tags(), tags()
        env.frame(rx_tag, MEAS_DONE, burst.t2(5))
        env.frame(tx_tag, MEAS_TX, burst.t2(5) + 300)
        burst.frames[5] = (rx_tag, tx_tag)
        if ack_first:
            env.txd(session, 5, tx_tag, kind=TXK_ACK, status=TXS_SENT, delay=1)
            env.rx(session, 5, rx_tag, kind=RXK_FRAME, delay=20)
        else:
            env.rx(session, 5, rx_tag, kind=RXK_FRAME, delay=1)
            await env.wait_for(lambda: requested(env, rx_tag), what="claim of frame 5")
            await env.idle(30)
            env.txd(session, 5, tx_tag, kind=TXK_ACK, status=TXS_SENT, delay=1)
        await burst.wait_local(2)
        env.close(session)
        burst.report(5)
        await env.wait_for(lambda: burst.ends(), limit=timeout + 4000, what="burst end")
        await env.idle(20)
        seen = {r["token"]: (r["status"], r["t3"]) for r in records_of(env, session)}
        env.log.info("acknowledgment %s the frame: expected 4 NO_REPORT and 5 COMPLETE with t3 %d, "
                     "seen %s", "before" if ack_first else "after", burst.t2(5) + 300, seen)
        burst.check({4: "NO_REPORT", 5: "COMPLETE"})
        no_change(env, before, "acknowledgment of the newer exchange")


# Drop, lane and timeout rules of a burst's peer frames

FAR = 1 << 40


class Peer:
    """One peer frame of a burst with its answers, acknowledgment and follow-up stamps."""

    def __init__(self, env, tags, session, token, chain=2, snr=41, los=9, causes=0b101, cfo=-321):
        self.env = env
        self.tags = tags
        self.session = session
        self.token = token
        self.rx_tag, self.tx_tag = tags(), tags()
        self.t2 = 1_000_000 * (session + 1) + 1_000 * token
        self.t3 = self.t2 + 450
        self.t1 = 500_000 * (session + 1) + 7 * token
        self.t4 = self.t1 + 1_900
        self.answer = dict(chain=chain, snr=snr, los=los, integrity=causes, cfo=cfo)

    def send(self, hold_rx=False, hold_tx=False, ack=True, fu=None):
        env = self.env
        env.frame(self.rx_tag, MEAS_DONE, self.t2, delay=FAR if hold_rx else 0, **self.answer)
        env.frame(self.tx_tag, MEAS_TX, self.t3, delay=FAR if hold_tx else 0)
        env.rx(self.session, self.token, self.rx_tag, kind=RXK_FRAME,
               fu=fu.follow_up() if fu is not None else None, delay=1)
        if ack:
            self.ack()

    def ack(self, delay=3):
        self.env.txd(self.session, self.token, self.tx_tag, kind=TXK_ACK, status=TXS_SENT,
                     delay=delay)

    def follow_up(self):
        return (self.token, self.t1, self.t4)

    def report(self, delay=2):
        self.env.rx(self.session, next_token(self.token), self.tags(), kind=RXK_REPORT,
                    fu=self.follow_up(), delay=delay)

    def records(self):
        return [r for r in records_of(self.env, self.session) if r["token"] == self.token]

    def claimed(self):
        return requested(self.env, self.rx_tag)

    def slot(self):
        return claim_of(self.env, self.rx_tag)[1]

    def expected(self, status, burst_seq, flag=0, t2=True, t3=True, fu=True):
        """Record fields by the record table, with the stamps that arrived."""
        answer = self.answer if t2 else dict(chain=0, snr=0, los=0, integrity=0)
        return dict(rtype=1, status=status, session=self.session, token=self.token, role=1,
                    t1=self.t1 if fu else 0, t2=self.t2 if t2 else 0, t3=self.t3 if t3 else 0,
                    t4=self.t4 if fu else 0, toa_valid=int(t2), toa_chain=answer["chain"],
                    snr=answer["snr"], los=answer["los"], retries=0,
                    burst_seq=burst_seq & 0xFFF, integrity=(answer["integrity"] & 7) | flag << 3)


def next_token(token):
    return token % 255 + 1


def claim_of(env, tag):
    """(cycle, slot) of the first claim of a tag, or (None, None)."""
    for item in env.join_log:
        if item[0] == "request" and item[4] == tag and item[2] != JOIN_CANCEL:
            return item[1], item[3]
    return None, None


def hold_answer(env, tag):
    if tag in env.frames:
        env.frames[tag]["ready"] = FAR
    env.answers = [(FAR if item[2] == tag else item[0], *item[1:]) for item in env.answers]


def release_answer(env, tag, delay=1):
    due = env.cycle + delay
    if tag in env.frames:
        env.frames[tag]["ready"] = due
    env.answers = [(min(item[0], due) if item[2] == tag else item[0], *item[1:])
                   for item in env.answers]


def answered(env, tag):
    return any(item[0] == "answer" and item[3] == tag for item in env.join_log)


def accept_first(env, start):
    """Accept only the oldest waiting record, in cycle start."""
    env.pending_accept = deque([start] + [FAR] * (len(env.pending_accept) - 1))
    env.hold_accepts = False


def check_fields(record, expected, what):
    wrong = {key: (record[key], value) for key, value in expected.items() if record[key] != value}
    text = ", ".join(f"{key} seen {seen} expected {want}" for key, (seen, want) in wrong.items())
    assert not wrong, f"{what}: {text}"


def check_transfer(env, peer, avg_slot, stamps_valid, record):
    mine = [item for item in env.avgs if item["session"] == peer.session and
            item["t1"] == record["t1"] and item["t2"] == record["t2"] and
            item["t3"] == record["t3"] and item["t4"] == record["t4"]]
    assert len(mine) == 1, f"token {peer.token}: averaging transfers {mine}"
    item = mine[0]
    assert item["avg_slot"] == avg_slot and item["stamps_valid"] == stamps_valid, item
    assert item["integrity"] == record["integrity"] & 7, item
    if record["toa_valid"]:
        assert item["cfo"] == peer.answer["cfo"], item


async def rx_ready_high(env, cycles):
    """How many of the next cycles have rx.ready high."""
    high = 0
    for _ in range(cycles):
        await FallingEdge(env.dut.clk)
        await ReadOnly()
        high += int(env.dut.rx_ready.value)
    return high


async def wait_claim(env, peer, limit, what):
    """Wait up to limit cycles for the RX claim of a peer frame."""
    start = env.cycle
    for _ in range(limit):
        if peer.claimed():
            return env.cycle - start
        await env.idle(1)
    raise AssertionError(f"{what}: expected the RX claim of frame {peer.token} within {limit} "
                         f"cycles, seen none")


async def followed_exchange_left_open(env, tags, session, burst_seq, tx_answer):
    """Frame A waits for its joins, with its answers held back, when frame B brings A's
    follow-up and opens the second lane. Frame C then finds both exchanges open."""
    await start_burst(env, session, 20, exchanges=4, avg_slot=5, tag=tags(), burst_seq=burst_seq)
    first, second, third = (Peer(env, tags, session, token) for token in (31, 32, 33))

    # Send A with both answers held
    opened = env.cycle
    first.send(hold_rx=True, hold_tx=True)
    await env.wait_for(lambda: first.claimed() and requested(env, first.tx_tag),
                       what="both claims of A")
    if tx_answer:
        release_answer(env, first.tx_tag)
        await env.wait_for(lambda: answered(env, first.tx_tag), what="TX answer of A")

    # Send B with A's follow-up and let it complete locally
    second.send(fu=first)
    await env.wait_for(lambda: len(outcomes_of(env, session, OUT_NEXT)) == 1,
                       what="local outcome of B")
    settled = env.cycle
    await env.idle(20)
    assert not first.records(), f"A ended early: {first.records()}"

    # Send C, which must wait while A and B are open
    third.send(ack=False)
    await env.idle(30)
    high = await rx_ready_high(env, 200)
    seen = [r["status"] for r in first.records()]
    env.log.info("frame C with A (follow-up in, joins out) and B open: expected no record of A, "
                 "no claim of C and rx.ready low; seen records of A %s, claim of C %s, rx.ready "
                 "high in %d of 200 cycles", seen, third.claimed(), high)
    assert not seen, f"A must not end while its joins are out, seen {seen}"
    assert not third.claimed(), "C claimed a lane while both exchanges were open"
    assert high == 0, f"rx.ready was high in {high} cycles while C waited"
    return first, second, third, opened, settled


async def finish_three(env, session, second, third, before, burst_seq):
    """C claims A's lane after A's record; then B and C complete with their reports."""
    third.ack(delay=1)
    await env.wait_for(lambda: len(outcomes_of(env, session, OUT_NEXT)) == 3,
                       what="local outcomes of A, B and C")
    env.close(session)
    second.report()
    third.report(delay=8)
    await env.wait_for(lambda: outcomes_of(env, session, OUT_BURST_END) and env.credits == 2,
                       what="burst end")
    await env.idle(20)
    for peer in (second, third):
        records = peer.records()
        assert len(records) == 1, f"token {peer.token}: records {records}"
        check_fields(records[0], peer.expected("COMPLETE", burst_seq), f"record of {peer.token}")
        check_transfer(env, peer, 5, 1, records[0])
    no_change(env, before, "burst with a followed exchange left open")


@cocotb.test()
async def test_drop_keeps_followed_exchange(dut):
    """Exchange A has its follow-up but still waits for its joins when a third frame C finds
    A and B open. A is not ended NO_REPORT, C waits with rx.ready low, and once A's answers
    come A ends COMPLETE with all four stamps and C takes A's lane."""
    env = await setup(dut, report_timeout=1 << 20, xchg_timeout=1 << 20)
    tags = Tags()
    session, burst_seq = 3, 0x5A7C
    env.floor_rule = lambda item: int(item["t1"] == 500_000 * (session + 1) + 7 * 31)
    before = env.counters()
    first, second, third, _, _ = await followed_exchange_left_open(env, tags, session,
                                                                   burst_seq, tx_answer=False)

    # Let A's answers come
    release_answer(env, first.rx_tag)
    release_answer(env, first.tx_tag, delay=3)
    await env.wait_for(lambda: first.records(), what="record of A")
    record = first.records()[0]
    env.log.info("A's answers released: expected COMPLETE with t1 %d t2 %d t3 %d t4 %d, seen %s "
                 "with t1 %d t2 %d t3 %d t4 %d", first.t1, first.t2, first.t3, first.t4,
                 record["status"], record["t1"], record["t2"], record["t3"], record["t4"])
    check_fields(record, first.expected("COMPLETE", burst_seq, flag=1), "record of A")
    check_transfer(env, first, 5, 1, record)

    # Check that C takes A's lane after A's record
    await wait_claim(env, third, 400, "C after A's record")
    claimed, slot = claim_of(env, third.rx_tag)
    env.log.info("expected C in A's lane %d after A's record at %d, seen lane %d at %d",
                 first.slot(), record["cycle"], slot, claimed)
    assert slot == first.slot() and claimed > record["cycle"]
    await finish_three(env, session, second, third, before, burst_seq)


@cocotb.test()
async def test_frame_waits_followed_exchange_timeout(dut):
    """As above, but A's t2 answer never comes. A ends TIMEOUT by its exchange timeout with t1
    and t4 from the follow-up and its t3, C waits until then and takes A's lane."""
    timeout = 1500
    env = await setup(dut, report_timeout=1 << 20, xchg_timeout=timeout)
    tags = Tags()
    session, burst_seq = 6, 0x0123
    env.floor_rule = lambda item: int(item["t1"] == 500_000 * (session + 1) + 7 * 31)
    before = env.counters()
    first, second, third, opened, settled = await followed_exchange_left_open(
        env, tags, session, burst_seq, tx_answer=True)

    # Wait for A's exchange timeout
    early, late = timeout + 1, timeout + 3 * (1 << timeout_shift(timeout)) + 340 + \
        END_TO_RECORD + 16
    await env.wait_for(lambda: first.records(), limit=timeout + late + 400, what="record of A")
    record = first.records()[0]
    env.log.info("A without its t2: expected TIMEOUT t1 %d t2 0 t3 %d t4 %d, %d cycles or more "
                 "after its frame and at most %d after B's outcome; seen %s t1 %d t2 %d t3 %d t4 "
                 "%d, %d and %d cycles", first.t1, first.t3, first.t4, early, late,
                 record["status"], record["t1"], record["t2"], record["t3"], record["t4"],
                 record["cycle"] - opened, record["cycle"] - settled)
    check_fields(record, first.expected("TIMEOUT", burst_seq, flag=1, t2=False), "record of A")
    check_transfer(env, first, 5, 0, record)
    assert record["cycle"] - opened >= early, "A ended before its timeout"
    assert record["cycle"] - settled <= late, "A ended after the bound"
    assert any(item[0] == "request" and item[2] == JOIN_CANCEL and item[4] == first.rx_tag
               for item in env.join_log), "A's RX claim was not cancelled"

    # Check that C takes A's lane after A's record
    await wait_claim(env, third, 400, "C after A's record")
    claimed, slot = claim_of(env, third.rx_tag)
    env.log.info("expected C in A's lane %d after A's record at %d, seen lane %d at %d",
                 first.slot(), record["cycle"], slot, claimed)
    assert slot == first.slot() and claimed > record["cycle"]
    await finish_three(env, session, second, third, before, burst_seq)


async def lane_round(env, peers, session, count):
    """Send a frame with its acknowledgment and wait for its local outcome."""
    for peer in peers:
        peer.send()
        count += 1
        await env.wait_for(lambda: len(outcomes_of(env, session, OUT_NEXT)) == count,
                           what=f"local outcome of {peer.token}")
    return count


@cocotb.test()
async def test_lane_takes_free_secondary(dut):
    """Neither lane holds an open exchange. With the primary's ended exchange waiting for its
    acceptance, the next frame takes the free secondary at once; with the secondary's
    waiting, it takes the free primary."""
    env = await setup(dut)
    tags = Tags()
    session = 4
    await start_burst(env, session, 20, exchanges=4, avg_slot=3, tag=tags())
    before = env.counters()
    first, second, third = (Peer(env, tags, session, token) for token in (31, 32, 33))
    count = await lane_round(env, [first], session, 0)
    primary = first.slot()

    # End the primary's exchange and hold its acceptance
    env.hold_accepts = True
    first.report()
    await env.wait_for(lambda: first.records(), what="record of 31")
    await env.idle(20)
    accepted = len(env.accepts)
    second.send()
    waited = await wait_claim(env, second, 200, "primary undelivered, secondary free")
    env.log.info("primary %d undelivered: expected 32 in the other lane without waiting, seen "
                 "lane %d after %d cycles, %d acceptances since", primary, second.slot(), waited,
                 len(env.accepts) - accepted)
    assert second.slot() != primary and len(env.accepts) == accepted
    release_accepts(env, env.cycle + 2)
    count += 1
    await env.wait_for(lambda: len(outcomes_of(env, session, OUT_NEXT)) == count,
                       what="local outcome of 32")
    secondary = second.slot()

    # End the secondary's exchange and hold its acceptance
    env.hold_accepts = True
    second.report()
    await env.wait_for(lambda: second.records(), what="record of 32")
    await env.idle(20)
    accepted = len(env.accepts)
    third.send()
    waited = await wait_claim(env, third, 200, "secondary undelivered, primary free")
    env.log.info("secondary %d undelivered: expected 33 in the primary %d, seen lane %d after %d "
                 "cycles", secondary, primary, third.slot(), waited)
    assert third.slot() == primary and len(env.accepts) == accepted
    release_accepts(env, env.cycle + 2)
    count += 1
    await env.wait_for(lambda: len(outcomes_of(env, session, OUT_NEXT)) == count,
                       what="local outcome of 33")
    env.close(session)
    third.report()
    await env.wait_for(lambda: outcomes_of(env, session, OUT_BURST_END) and env.credits == 2,
                       what="burst end")
    for peer in (first, second, third):
        check_fields(peer.records()[0], peer.expected("COMPLETE", 0), f"record of {peer.token}")
    no_change(env, before, "lane choice")


@cocotb.test()
async def test_frame_waits_both_lanes_undelivered(dut):
    """Both lanes hold ended exchanges whose records wait for acceptance. The next frame waits
    with rx.ready low and takes the lane delivered first: the secondary, then the primary."""
    env = await setup(dut)
    tags = Tags()
    session = 5
    await start_burst(env, session, 20, exchanges=6, avg_slot=4, tag=tags())
    before = env.counters()
    peers = {token: Peer(env, tags, session, token) for token in range(31, 36)}
    count = await lane_round(env, [peers[31], peers[32]], session, 0)
    lanes = {"primary": peers[31].slot(), "secondary": peers[32].slot()}
    assert lanes["primary"] != lanes["secondary"], lanes

    # End both lanes, the named one first, and make a frame wait for them
    rounds = [("secondary", 32, 31, 33), ("primary", 34, 33, 35)]
    for index, (lane, ends_first, ends_second, waiting) in enumerate(rounds):
        if index:
            count = await lane_round(env, [peers[34]], session, count)
            assert peers[34].slot() == lanes["primary"], "34 did not take the free primary"
        env.hold_accepts = True
        peers[ends_first].report()
        await env.wait_for(lambda: peers[ends_first].records(), what=f"record of {ends_first}")
        peers[ends_second].report()
        await env.wait_for(lambda: peers[ends_second].records(), what=f"record of {ends_second}")
        await env.idle(20)
        frame = peers[waiting]
        frame.send(ack=False)
        await env.idle(30)
        high = await rx_ready_high(env, 200)
        env.log.info("both lanes undelivered: expected no claim of %d and rx.ready low, seen "
                     "claim %s, rx.ready high in %d of 200 cycles", waiting, frame.claimed(), high)
        assert not frame.claimed() and high == 0
        accepted = len(env.accepts)
        accept_first(env, env.cycle + 2)
        await wait_claim(env, frame, 300, f"{lane} delivered first")
        env.log.info("%s delivered first: expected %d in lane %d, seen lane %d with %d "
                     "acceptances", lane, waiting, lanes[lane], frame.slot(),
                     len(env.accepts) - accepted)
        assert frame.slot() == lanes[lane] and len(env.accepts) == accepted + 1
        frame.ack(delay=1)
        release_accepts(env, env.cycle + 2)
        count += 1
        await env.wait_for(lambda: len(outcomes_of(env, session, OUT_NEXT)) == count,
                           what=f"local outcome of {waiting}")

    env.close(session)
    peers[35].report()
    await env.wait_for(lambda: outcomes_of(env, session, OUT_BURST_END) and env.credits == 2,
                       what="burst end")
    for peer in peers.values():
        check_fields(peer.records()[0], peer.expected("COMPLETE", 0), f"record of {peer.token}")
    no_change(env, before, "both lanes undelivered")


@cocotb.test()
async def test_timeout_wrap_edge_held_records(dut):
    """The least exchange timeout and then the least report timeout, while the host holds off
    every acceptance for 3000 cycles and a peer frame waits for its lane. Slots opened in that
    time still end TIMEOUT or NO_REPORT inside the stated bounds."""
    least, hold = 0, 3000
    env = await setup(dut, xchg_timeout=3000, report_timeout=1 << 20)
    tags = Tags()
    owner, other = 2, 3
    await start_burst(env, owner, 20, exchanges=6, avg_slot=1, tag=tags())
    await start_burst(env, other, 40, exchanges=2, avg_slot=2, tag=tags())
    before = env.counters()
    peers = {token: Peer(env, tags, owner, token) for token in range(31, 36)}
    count = await lane_round(env, [peers[31], peers[32]], owner, 0)

    # Fill both lanes with ended, undelivered exchanges, then make a frame wait
    async def lanes_held(tokens, waiting):
        env.hold_accepts = True
        for token in tokens:
            peers[token].report()
            await env.wait_for(lambda: peers[token].records(), what=f"record of {token}")
        await env.idle(20)
        peers[waiting].send(ack=False)
        await env.idle(30)
        assert not peers[waiting].claimed(), f"{waiting} claimed a lane that was not free"
        return env.cycle

    async def release(waiting):
        release_accepts(env, env.cycle + 2)
        await wait_claim(env, peers[waiting], 400, "frame after the acceptances")
        peers[waiting].ack(delay=1)

    # Time out responder slots opened across the hold
    held_from = await lanes_held([31, 32], 33)
    await timeouts_in_window(env, least, [8, 9, 10, 11], 70, gap=700,
                             what="least exchange timeout, frame waiting")
    assert not peers[33].claimed() and len(env.pending_accept) == 6
    await until(env, held_from + hold)
    env.dut.xchg_timeout.value = 3000
    await release(33)
    count += 1
    await env.wait_for(lambda: len(outcomes_of(env, owner, OUT_NEXT)) == count,
                       what="local outcome of 33")
    count = await lane_round(env, [peers[34]], owner, count)

    # Time out the other burst's exchange, which reaches its report state during the hold
    guest = Peer(env, tags, other, 51)
    guest.send(hold_rx=True)
    await env.wait_for(lambda: guest.claimed() and answered(env, guest.tx_tag),
                       what="claims of the other burst's frame")
    held_from = await lanes_held([33, 34], 35)
    env.dut.report_timeout.value = least
    await env.idle(100)
    release_answer(env, guest.rx_tag)
    await env.wait_for(lambda: outcomes_of(env, other, OUT_NEXT), what="local outcome of 51")
    local = outcomes_of(env, other, OUT_NEXT)[0]["cycle"]
    last = last_answer(env, [guest.rx_tag, guest.tx_tag])
    early, late = least + 1, least + 3 * 4 + 340 + END_TO_RECORD + 16
    await env.wait_for(lambda: guest.records(), limit=late + 200, what="record of 51")
    record = guest.records()[0]
    env.log.info("least report timeout, frame waiting: expected NO_REPORT %d or more cycles after "
                 "the last answer and at most %d after the local outcome, seen %s after %d and "
                 "%d", early, late, record["status"], record["cycle"] - last,
                 record["cycle"] - local)
    assert record["status"] == "NO_REPORT"
    assert early <= record["cycle"] - last and record["cycle"] - local <= late
    assert not peers[35].claimed()
    await until(env, held_from + hold)
    env.dut.report_timeout.value = 1 << 20
    await release(35)
    count += 1
    await env.wait_for(lambda: len(outcomes_of(env, owner, OUT_NEXT)) == count,
                       what="local outcome of 35")

    # Finish both bursts
    env.close(owner)
    env.close(other)
    peers[35].report()
    await env.wait_for(lambda: outcomes_of(env, owner, OUT_BURST_END) and
                       outcomes_of(env, other, OUT_BURST_END), what="burst ends")
    await env.idle(40)
    assert env.credits == 4 + 4, env.credit_log
    for peer in peers.values():
        check_fields(peer.records()[0], peer.expected("COMPLETE", 0), f"record of {peer.token}")
    no_change(env, before, "timeouts while acceptances are held")


@cocotb.test()
async def test_timeout_bounds_at_shift_edges(dut):
    """Exchange timeouts of 0, 127, 128, 511 and 512 cycles, each on eight slots opened a cycle
    apart, end inside the stated window."""
    env = await setup(dut)
    await timeout_edges(env, [0, 127, 128, 511, 512], list(range(1, 9)), 60)



async def local_outcome(env, session, count, what):
    await env.wait_for(lambda: len(outcomes_of(env, session, OUT_NEXT)) >= count,
                       what=f"local outcome of {what}")


@cocotb.test()
async def test_lane_retire_beside_lane_pass(dut):
    """One lane's ended exchange retires when its record is accepted, from 6 cycles before to 8
    after a peer frame that takes a lane of the same burst. The burst keeps its count: the next
    frame takes the other lane, a frame past the limit is counted no_burst, and the burst ends
    once with its two credits."""
    env = await setup(dut)
    tags = Tags()
    for index, offset in enumerate(range(-6, 9)):
        session = 1 + index % 7
        token = 20 + index
        await start_burst(env, session, token, exchanges=3, avg_slot=index % 8, tag=tags())
        before = env.counters()
        credits = env.credits
        base = len(outcomes_of(env, session, OUT_NEXT))
        peers = [Peer(env, tags, session, 40 + 4 * index + number) for number in range(4)]
        await lane_round(env, peers[:1], session, base)
        env.hold_accepts = True
        peers[0].report()
        await env.wait_for(lambda: peers[0].records(), what="record of the first exchange")
        await env.idle(10)

        # Accept the first record beside the second frame
        release = env.cycle + 8
        for cycle, step in sorted([(release, "accept"), (release + offset, "frame")]):
            await until(env, cycle)
            if step == "accept":
                release_accepts(env, cycle)
            else:
                peers[1].send()
        await local_outcome(env, session, base + 2, "the second exchange")
        peers[2].send(fu=peers[1])
        await local_outcome(env, session, base + 3, "the third exchange")

        # Send a frame past the limit, then close
        peers[3].send(ack=False)
        await env.idle(60)
        env.close(session)
        peers[2].report()
        await env.wait_for(lambda: outcomes_of(env, session, OUT_BURST_END) and
                           env.credits == credits + 2, what="burst end")
        await env.idle(30)
        change = counter_change(env, before)
        lanes = [peer.slot() for peer in peers[:3]]
        seen = {peer.token: [r["status"] for r in peer.records()] for peer in peers}
        env.log.info("frame %+d cycles from the acceptance: expected the second and third in "
                     "different lanes, three COMPLETE, one no_burst and one burst end; seen lanes "
                     "%s, records %s, counters %s, burst ends %d", offset, lanes, seen, change,
                     len([end for end in outcomes_of(env, session, OUT_BURST_END)
                          if end["token"] == token]))
        assert lanes[1] != lanes[2] and lanes[0] in lanes[1:], lanes
        for peer in peers[:3]:
            check_fields(peer.records()[0], peer.expected("COMPLETE", 0), f"record of {peer.token}")
        assert not peers[3].records() and not peers[3].claimed()
        assert change == {"duplicate": 0, "stale": 0, "out_of_order": 0, "no_burst": 1,
                          "join_unmatched": 0, "protocol": 0}, change
        assert len([end for end in outcomes_of(env, session, OUT_BURST_END)
                    if end["token"] == token]) == 1
    await everything_free(env, tags, list(range(8, 16)), 120)


@cocotb.test()
async def test_retire_beside_burst_end(dut):
    """The last lane of a closed burst retires and ends the burst 1 to 6 cycles before or after a
    lane of another burst retires. Each burst ends once with its two credits, and the other
    burst's next frame takes its retired lane."""
    env = await setup(dut)
    tags = Tags()
    cases = [(gap, ending_first) for gap in range(1, 7) for ending_first in (True, False)]
    for index, (gap, ending_first) in enumerate(cases):
        ending, going = 1 + index % 3, 4 + index % 3
        token = 10 + index
        await start_burst(env, ending, token, exchanges=1, avg_slot=0, tag=tags())
        await start_burst(env, going, token, exchanges=2, avg_slot=1, tag=tags())
        before = env.counters()
        credits = env.credits
        ends = {session: len(outcomes_of(env, session, OUT_BURST_END)) for session in (ending, going)}
        base = len(outcomes_of(env, going, OUT_NEXT))
        last = Peer(env, tags, ending, 60 + 3 * index)
        lane, next_frame = (Peer(env, tags, going, 61 + 3 * index + number) for number in (0, 1))
        await lane_round(env, [last], ending, len(outcomes_of(env, ending, OUT_NEXT)))
        await lane_round(env, [lane], going, base)

        # End both exchanges with their acceptances held, then accept them gap cycles apart
        env.hold_accepts = True
        env.close(ending)
        for peer in ([last, lane] if ending_first else [lane, last]):
            peer.report()
            await env.wait_for(lambda: peer.records(), what=f"record of {peer.token}")
        await env.idle(10)
        release_accepts(env, env.cycle + 2, gap - 1)
        await env.wait_for(lambda: len(outcomes_of(env, ending, OUT_BURST_END)) > ends[ending] and
                           env.credits == credits + 2, what="end of the closed burst")

        # Go on with the other burst in its retired lane
        next_frame.send()
        await local_outcome(env, going, base + 2, "the next frame")
        env.close(going)
        next_frame.report(delay=6)
        await env.wait_for(lambda: len(outcomes_of(env, going, OUT_BURST_END)) > ends[going] and
                           env.credits == credits + 4, what="end of the other burst")
        await env.idle(20)
        env.log.info("acceptances %d cycles apart, %s first: expected one end each, credits +4 and "
                     "the next frame in lane %d; seen ends %d and %d, credits %+d, lane %d", gap,
                     "the ending burst" if ending_first else "the other burst", lane.slot(),
                     len(outcomes_of(env, ending, OUT_BURST_END)) - ends[ending],
                     len(outcomes_of(env, going, OUT_BURST_END)) - ends[going],
                     env.credits - credits, next_frame.slot())
        assert len(outcomes_of(env, ending, OUT_BURST_END)) == ends[ending] + 1
        assert len(outcomes_of(env, going, OUT_BURST_END)) == ends[going] + 1
        assert env.credits == credits + 4 and next_frame.slot() == lane.slot()
        for peer in (last, lane, next_frame):
            check_fields(peer.records()[0], peer.expected("COMPLETE", 0), f"record of {peer.token}")
        no_change(env, before, f"acceptances {gap} apart")
    await everything_free(env, tags, list(range(8, 16)), 150)


@cocotb.test()
async def test_ack_taken_while_frame_waits(dut):
    """Our acknowledgment of exchange A comes only while frame C waits behind A and B, A with
    its follow-up. The TX-done is taken although rx.ready is low, A claims its t3 and ends
    COMPLETE with its four stamps, and C then takes A's lane."""
    env = await setup(dut, report_timeout=1 << 20, xchg_timeout=1 << 20)
    tags = Tags()
    session, burst_seq = 5, 0x0A5C
    env.floor_rule = lambda item: int(item["t1"] == 500_000 * (session + 1) + 7 * 31)
    await start_burst(env, session, 20, exchanges=4, avg_slot=5, tag=tags(), burst_seq=burst_seq)
    before = env.counters()
    first, second, third = (Peer(env, tags, session, token) for token in (31, 32, 33))

    # Send A without its acknowledgment, then B with A's follow-up
    first.send(hold_rx=True, ack=False)
    await env.wait_for(lambda: first.claimed(), what="RX claim of A")
    second.send(fu=first)
    await env.wait_for(lambda: len(outcomes_of(env, session, OUT_NEXT)) == 1,
                       what="local outcome of B")
    await env.idle(20)

    # Send C, which waits while A and B are open
    third.send(ack=False)
    await env.idle(30)
    high = await rx_ready_high(env, 100)
    env.log.info("frame C behind A (follow-up in, no acknowledgment) and B: expected no claim "
                 "of C and rx.ready low, seen claim %s and rx.ready high in %d of 100 cycles",
                 third.claimed(), high)
    assert not third.claimed() and high == 0 and not first.records()

    # Send A's acknowledgment while C waits
    first.ack(delay=1)
    await env.wait_for(lambda: requested(env, first.tx_tag), limit=200,
                       what="TX claim of A while C waits")
    assert not third.claimed(), "C claimed a lane before A ended"
    release_answer(env, first.rx_tag)
    await env.wait_for(lambda: first.records(), what="record of A")
    record = first.records()[0]
    env.log.info("A's acknowledgment taken while C waited: expected COMPLETE with t3 %d, seen %s "
                 "with t3 %d", first.t3, record["status"], record["t3"])
    check_fields(record, first.expected("COMPLETE", burst_seq, flag=1), "record of A")
    check_transfer(env, first, 5, 1, record)

    # Check that C takes A's lane after A's record
    await wait_claim(env, third, 400, "C after A's record")
    claimed, slot = claim_of(env, third.rx_tag)
    assert slot == first.slot() and claimed > record["cycle"]
    await finish_three(env, session, second, third, before, burst_seq)


async def burst_returns(env, session, want, what):
    """Wait for the burst's two credits and check the unused records given with them"""
    await env.wait_for(lambda: any(s == session for s in env.ended_bursts), limit=30000,
                       what=what)
    index = env.ended_bursts.index(session)
    got = env.burst_unused[index]
    env.log.info("%s: %d unused records returned, %d expected", what, got, want)
    assert got == want, f"{what}: {got} unused records returned, expected {want}"


def local_outcomes(env, session):
    return sum(o["kind"] == OUT_NEXT and o["session"] == session for o in env.outcomes)


@cocotb.test()
async def test_burst_unused_records(dut):
    """Every burst returns with its two credits the reserved records it never writes."""
    env = await setup(dut, report_timeout=2000)
    env.ended_bursts = []
    env.burst_unused = []

    # Name each two-credit return by the burst started before it, one burst at a time

    async def follow():
        seen = 0
        while True:
            await env.idle(1)
            while seen < len(env.credit_log):
                if env.credit_log[seen][1] == 2:
                    env.burst_unused.append(env.unused_log[seen])
                    env.ended_bursts.append(order.pop(0))
                seen += 1

    order = []
    cocotb.start_soon(follow())

    # A burst with two exchanges, closed
    order.append(30)
    await start_burst(env, 30, 1, exchanges=4, avg_slot=0, tag=0x10)
    peer_frame(env, 30, 100, 0x20, 0x21, 10_000, 10_400)
    await env.wait_for(lambda: local_outcomes(env, 30) == 1, what="first local outcome")
    peer_frame(env, 30, 101, 0x22, 0x23, 20_000, 20_400, fu=(100, 5_000, 5_900))
    await env.wait_for(lambda: local_outcomes(env, 30) == 2, what="second local outcome")
    env.close(30)
    env.rx(30, 102, 0x24, kind=RXK_REPORT, fu=(101, 15_000, 15_900), delay=10)
    await burst_returns(env, 30, 2, "closed after two exchanges")

    # A burst request that fails
    order.append(31)
    env.open(31, 5, role=1, exchanges=4)
    env.txd(31, 5, 0x30, status=TXS_NO_ACK, delay=2)
    await burst_returns(env, 31, 4, "failed burst request")

    # A burst closed before its request is acknowledged writes nothing
    order.append(32)
    env.open(32, 9, role=1, exchanges=4)
    env.close(32)
    await env.wait_for(lambda: env.close_done == 1, what="close")
    env.txd(32, 9, 0x31, status=TXS_ACKED, delay=2)
    await burst_returns(env, 32, 5, "closed before the acknowledgment")

    # An abort before the request is acknowledged
    order.append(33)
    env.open(33, 3, role=1, exchanges=4)
    await env.idle(20)
    env.abort(33)
    await burst_returns(env, 33, 3, "abort of the burst request")

    # An abort of a live burst with no exchange
    order.append(34)
    await start_burst(env, 34, 1, exchanges=4, avg_slot=1, tag=0x40)
    env.abort(34)
    await burst_returns(env, 34, 4, "abort with no exchange")

    # An abort with one exchange before its local outcome
    order.append(35)
    await start_burst(env, 35, 1, exchanges=4, avg_slot=2, tag=0x48)
    env.frame(0x50, MEAS_DONE, 30_000, delay=100000)
    env.frame(0x51, MEAS_TX, 30_400)
    env.rx(35, 110, 0x50, kind=RXK_FRAME, delay=1)
    env.txd(35, 110, 0x51, kind=TXK_ACK, status=TXS_SENT, delay=3)
    await env.idle(40)
    assert local_outcomes(env, 35) == 0
    env.abort(35)
    await burst_returns(env, 35, 3, "abort with one exchange before its local outcome")

    # An abort with one exchange past its local outcome
    order.append(36)
    await start_burst(env, 36, 1, exchanges=4, avg_slot=3, tag=0x58)
    peer_frame(env, 36, 120, 0x60, 0x61, 40_000, 40_400)
    await env.wait_for(lambda: local_outcomes(env, 36) == 1, what="local outcome")
    env.abort(36)
    await burst_returns(env, 36, 3, "abort with one exchange past its local outcome")

    # An abort with both lanes past their local outcome
    order.append(37)
    await start_burst(env, 37, 1, exchanges=3, avg_slot=4, tag=0x68)
    peer_frame(env, 37, 130, 0x70, 0x71, 50_000, 50_400)
    await env.wait_for(lambda: local_outcomes(env, 37) == 1, what="first local outcome")
    peer_frame(env, 37, 131, 0x72, 0x73, 60_000, 60_400)
    await env.wait_for(lambda: local_outcomes(env, 37) == 2, what="second local outcome")
    env.abort(37)
    await burst_returns(env, 37, 1, "abort with two exchanges past their local outcome")

    # An abort of a burst request that waits for its re-send
    order.append(38)
    env.open(38, 7, role=1, exchanges=3, retries_left=1)
    env.txd(38, 7, 0x78, status=TXS_NO_ACK, delay=2)
    await env.wait_for(lambda: any(o["kind"] == OUT_RETRY and o["session"] == 38
                                   for o in env.outcomes), what="re-send outcome")
    env.abort(38)
    await burst_returns(env, 38, 2, "abort of a request waiting for its re-send")

    assert env.stray_unused == 0, f"{env.stray_unused} unused counts shown without a burst return"
    assert env.credits == 18, f"{env.credits} credits returned by nine bursts"

