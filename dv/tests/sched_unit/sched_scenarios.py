"""Scheduler scenarios shared by the full and lite unit tests."""
import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from sched_env import (ACT_ABORT, ACT_DELETE, ACT_START, FU_DELTA_LIMIT, MASK48, OUT_NEXT,
                       SS_FLIGHT, SS_FREE, SS_IDLE, SS_QUEUED, SS_WAIT, WIN_ACTION, WIN_READ,
                       WIN_WRITE, SchedEnv)


def seed_of(dut):
    return cocotb.RANDOM_SEED


async def start_sessions(env, sessions, **fields):
    for session in sessions:
        err = await env.configure(session, **fields)
        assert not err, f"configuration of session {session} refused"
    for session in sessions:
        err = await env.action(session, ACT_START)
        assert not err, f"start of session {session} refused"


async def wait_quiet(env, sessions, limit=400000):
    """Wait until every listed session has finished its bursts and the matcher is empty."""

    def done():
        for session in sessions:
            entry = env.sessions[session]
            cfg = entry.cfg
            if entry.running and entry.bursts_done < cfg["bursts"]:
                return False
        return not env.busy()

    await env.wait_for(done, limit=limit, what="sessions to finish")
    await ClockCycles(env.dut.clk, 50)


async def check_idle(env, sessions):
    for session in sessions:
        state = await env.read_state(session)
        entry = env.sessions[session]
        assert state["state"] == SS_IDLE, f"session {session} in state {state['state']}"
        assert state["token"] == entry.token, f"session {session} token {state['token']}"
        assert state["queued"] == 0, f"session {session} still queued"


async def run_sweep_first_access(dut):
    """The sweep holds the window off, and the first access after it is served."""
    env = SchedEnv(dut, seed=seed_of(dut))
    await env.start()
    read = cocotb.start_soon(env.win(WIN_READ, 5, 2))
    cycles = await env.wait_sweep()
    assert cycles <= 2100, f"sweep took {cycles} cycles"
    rdata, err = await read
    assert not err and rdata == 0, f"first read gave {rdata:#x} err {err}"
    _, err = await env.win(WIN_WRITE, 5, 0, 0x1234)
    assert not err
    rdata, _ = await env.win(WIN_READ, 5, 0)
    assert rdata == 0x1234, f"read back {rdata:#x}"
    _, err = await env.win(WIN_WRITE, 5, 2, 1)
    assert err, "write to a state word was accepted"
    _, err = await env.win(WIN_READ, env.num_sessions, 0)
    assert err, "access beyond the sessions was accepted"
    env.assert_clean()


async def run_responder_bursts(dut):
    """Responder sessions run their bursts with tokens, follow-ups and burst numbers."""
    env = SchedEnv(dut, seed=seed_of(dut) + 1)
    await env.start(tick_cycles=32)
    await env.wait_sweep()
    sessions = [0, 1, 7, 9]
    for index, session in enumerate(sessions):
        await env.configure(session, exchanges=1 + index, bursts=2, period=40, spacing=1 + index)
    for session in sessions:
        await env.action(session, ACT_START)
    await wait_quiet(env, sessions)
    for session in sessions:
        entry = env.sessions[session]
        expected = 2 * entry.cfg["exchanges"]
        assert entry.exchanges_done == expected, \
            f"session {session} ran {entry.exchanges_done} exchanges, expected {expected}"
    await check_idle(env, sessions)
    env.assert_clean()


async def run_all_due_one_tick(dut):
    """Every session starts at once and each is issued exactly its exchanges."""
    env = SchedEnv(dut, seed=seed_of(dut) + 2, ready_prob=0.6, delay=(10, 300))
    await env.start(tick_cycles=64)
    await env.wait_sweep()
    sessions = list(range(env.num_sessions))
    dut.cfg_enable.value = 0
    await start_sessions(env, sessions, exchanges=2, bursts=1, spacing=1)
    dut.cfg_enable.value = 1
    await wait_quiet(env, sessions, limit=600000)
    for session in sessions:
        assert env.sessions[session].requests == 2, \
            f"session {session} sent {env.sessions[session].requests} requests"
    await check_idle(env, sessions[:8] + sessions[-8:])
    env.log.info("%d requests, last at cycle %d", len(env.requests), env.requests[-1][0])
    env.assert_clean()


async def run_retries(dut):
    """Missing acknowledgments are re-sent with new tokens up to the limit."""
    env = SchedEnv(dut, seed=seed_of(dut) + 3, noack_prob=0.4)
    await env.start(tick_cycles=16)
    await env.wait_sweep()
    sessions = list(range(12))
    await start_sessions(env, sessions, exchanges=4, bursts=1, retry_limit=2, spacing=3)
    await wait_quiet(env, sessions)
    retries = sum(1 for _, data in env.requests if data["retry"])
    env.log.info("%d requests, %d re-sends", len(env.requests), retries)
    assert retries > 0, "no re-send was exercised"
    for session in sessions:
        assert env.sessions[session].exchanges_done == 4
    await check_idle(env, sessions)
    env.assert_clean()


async def run_initiators(dut, count, seed):
    env = SchedEnv(dut, seed=seed, delay=(20, 120))
    await env.start(tick_cycles=32)
    await env.wait_sweep()
    sessions = list(range(count))
    dut.cfg_enable.value = 0
    await start_sessions(env, sessions, role=1, exchanges=3, bursts=1, duration=0)
    dut.cfg_enable.value = 1
    await wait_quiet(env, sessions)
    for session in sessions:
        entry = env.sessions[session]
        assert entry.bursts_done == 1, f"session {session} ended {entry.bursts_done} bursts"
        assert entry.exchanges_done == 3
    await check_idle(env, sessions)
    env.assert_clean()


async def run_initiator_duration(dut):
    """A burst whose peer sends too few frames is closed at its duration."""
    env = SchedEnv(dut, seed=seed_of(dut) + 6, delay=(20, 60), peer_frames=lambda rng: 1)
    await env.start(tick_cycles=32)
    await env.wait_sweep()
    sessions = [3, 4]
    await start_sessions(env, sessions, role=1, exchanges=5, bursts=2, duration=20, period=60)
    await wait_quiet(env, sessions)
    for session in sessions:
        assert env.sessions[session].bursts_done == 2
    await check_idle(env, sessions)
    env.assert_clean()


async def run_abort_queued_and_in_flight(dut):
    """Abort, delete and re-create a queued session and abort one in flight."""
    env = SchedEnv(dut, seed=seed_of(dut) + 7, delay=(400, 800))
    await env.start(tick_cycles=64)
    await env.wait_sweep()
    count = min(240, env.num_sessions)
    # Sessions leave a wheel slot newest first, so an early one is still queued
    target = min(200, count - 21)
    sessions = list(range(count))
    dut.cfg_enable.value = 0
    await start_sessions(env, sessions, exchanges=1, bursts=1)
    dut.cfg_enable.value = 1

    # Abort, delete and re-create while queued
    await env.wait_for(lambda: env.opens >= XCHG_SLOTS_STARTED, what="slots to fill")
    state = await env.read_state(target)
    assert state["state"] == SS_QUEUED, f"session {target} in state {state['state']}"
    assert not await env.action(target, ACT_ABORT)
    state = await env.read_state(target)
    assert state["state"] == SS_IDLE and state["queued"] == 1
    assert not await env.action(target, ACT_DELETE)
    state = await env.read_state(target)
    assert state["state"] == SS_FREE
    await start_sessions(env, [target], exchanges=1, bursts=1)
    env.sessions[target].exchanges_done = 0
    env.sessions[target].bursts_done = 0
    env.sessions[target].requests = 0

    # Abort one in flight
    victim = env.requests[0][1]["session"]
    state = await env.read_state(victim)
    if state["state"] == SS_FLIGHT:
        assert not await env.action(victim, ACT_ABORT)
        env.log.info("aborted session %d in flight", victim)
    await wait_quiet(env, [s for s in sessions if s != victim], limit=800000)
    assert env.sessions[target].requests == 1, \
        f"re-created session sent {env.sessions[target].requests} requests"
    state = await env.read_state(target)
    assert state["state"] == SS_IDLE and state["queued"] == 0 and state["gen"] == 2
    env.assert_clean()


XCHG_SLOTS_STARTED = 16


def forged(env, session, gen, token, t1, t4):
    """Put an outcome on the port that the matcher stand-in does not own."""
    ex = {"session": session, "gen": gen, "token": token, "role": 0}
    env.outq.append((env.cycle, {"kind": OUT_NEXT, "ex": ex, "fu": (token, t1, t4)}))


async def run_model_counterexamples(dut):
    """A stray outcome of a waiting session and an old-generation outcome are dropped."""
    env = SchedEnv(dut, seed=seed_of(dut) + 9, noack_prob=1.0, delay=(20, 40))
    await env.start(tick_cycles=32)
    await env.wait_sweep()

    # Stray OUT_NEXT while the session waits for its re-send
    await start_sessions(env, [0], exchanges=2, bursts=1, retry_limit=2, spacing=30)
    await env.wait_for(lambda: 0 in env.live and env.live[0]["state"] == "retry",
                       what="a retry wait")
    ex = env.live[0]
    forged(env, 0, ex["gen"], ex["token"], 0x111, 0x222)
    await env.wait_for(lambda: not env.outq and env.presented is None, what="the stray outcome")
    state = await env.read_state(0)
    assert state["state"] == SS_WAIT and state["retry"] == 1, f"stray outcome moved {state}"
    env.noack_prob = 0.0
    await wait_quiet(env, [0])
    assert env.sessions[0].exchanges_done == 2

    # Old-generation outcome after abort and re-create
    env.delay = (300, 400)
    await start_sessions(env, [1], exchanges=2, bursts=1)
    await env.wait_for(lambda: 1 in env.live, what="session 1 in flight")
    old_gen, old_token = env.live[1]["gen"], env.live[1]["token"]
    assert not await env.action(1, ACT_ABORT)
    assert not await env.action(1, ACT_START)
    await env.wait_for(lambda: 1 in env.live, what="session 1 re-created in flight")
    forged(env, 1, old_gen, old_token, 0x333, 0x444)
    await env.wait_for(lambda: not any(o["ex"]["session"] == 1 and o["ex"]["gen"] == old_gen
                                       for _, o in env.outq) and env.presented is None,
                       what="the old outcome")
    state = await env.read_state(1)
    assert state["state"] == SS_FLIGHT, f"old outcome moved session 1 to {state['state']}"
    env.sessions[1].bursts_done = 0
    await wait_quiet(env, [1])
    assert env.sessions[1].exchanges_done == 2
    env.assert_clean()


async def run_reset_mid_traffic(dut):
    """A reset in mid-traffic clears every session, and work starts again after the sweep."""
    env = SchedEnv(dut, seed=seed_of(dut) + 11, ready_prob=0.7, delay=(30, 200))
    await env.start(tick_cycles=32)
    await env.wait_sweep()
    sessions = list(range(min(48, env.num_sessions)))
    await start_sessions(env, sessions, exchanges=3, bursts=2, period=30)
    await env.wait_for(lambda: len(env.requests) >= 40, what="traffic")

    # Reset with a window request already waiting
    env.log.info("reset after %d requests", len(env.requests))
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    env.forget()
    read = cocotb.start_soon(env.win(WIN_READ, 3, 2))
    await ClockCycles(dut.clk, 4)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await env.wait_sweep()
    rdata, err = await read
    assert not err and rdata == 0, f"session 3 after reset reads {rdata:#x}"
    state = await env.read_state(sessions[-1])
    assert state["state"] == SS_FREE and state["token"] == 0

    # Run again from the swept state
    before = len(env.requests)
    await start_sessions(env, sessions[:16], exchanges=2, bursts=1)
    await wait_quiet(env, sessions[:16])
    assert len(env.requests) - before == 32, f"{len(env.requests) - before} requests after reset"
    await check_idle(env, sessions[:16])
    env.assert_clean()


async def run_initiator_refused(dut):
    """A build without the initiator role refuses to start an initiator session."""
    env = SchedEnv(dut, seed=seed_of(dut) + 10)
    await env.start()
    await env.wait_sweep()
    await env.configure(2, role=1)
    _, err = await env.win(WIN_ACTION, 2, 0, ACT_START)
    assert err, "initiator start accepted"
    env.assert_clean()


async def run_backpressure_random(dut):
    """Random roles, losses, aborts and MAC backpressure keep every rule."""
    seed = seed_of(dut) + 8
    env = SchedEnv(dut, seed=seed, ready_prob=0.3, noack_prob=0.2, delay=(5, 150))
    rng = env.rng
    await env.start(tick_cycles=24)
    await env.wait_sweep()
    sessions = list(range(min(40, env.num_sessions)))
    for session in sessions:
        role = int(rng.random() < 0.3 and int(dut.HAS_INITIATOR.value))
        await env.configure(session, role=role, exchanges=rng.randint(1, 4),
                            bursts=rng.randint(1, 3), period=rng.randint(10, 80),
                            spacing=rng.randint(0, 5), duration=40 if role else 0,
                            asap=rng.randint(0, 1), retry_limit=rng.randint(0, 3))
        await env.action(session, ACT_START)
    for _ in range(30):
        await ClockCycles(dut.clk, rng.randint(50, 400))
        session = rng.choice(sessions)
        code = rng.choice([ACT_ABORT, ACT_DELETE])
        assert not await env.action(session, code)
        if code == ACT_DELETE:
            role = env.sessions[session].cfg["role"]
            await env.configure(session, role=role, exchanges=2, bursts=1,
                                duration=40 if role else 0)
        await env.action(session, ACT_START)
        env.sessions[session].bursts_done = 0
    await wait_quiet(env, sessions, limit=800000)
    env.log.info("%d requests, %d re-sends", len(env.requests),
                 sum(1 for _, data in env.requests if data["retry"]))
    env.assert_clean()


# Turnarounds (t1, t4 - t1) around the 32-bit limit, with t1 and t4 across the 48-bit wrap
TURNAROUND_CASES = [
    (0x0000_1234_5678, FU_DELTA_LIMIT - 1),
    (0x0000_1234_5678, FU_DELTA_LIMIT),
    (0x7FFF_0000_0001, 0),
    (0x8000_0000_0000, FU_DELTA_LIMIT + 1),
    (MASK48 - 999, 5000),
    (MASK48 - 9, FU_DELTA_LIMIT - 1),
    (0x0000_0000_0100, MASK48 - 4),
    (0x0123_4567_89AB, 0x0000_8000_0000),
    (0x0FED_CBA9_8765, 0x4000_0000_0000),
    (0x0000_0000_0000, FU_DELTA_LIMIT - 2),
]


async def run_follow_up_turnaround(dut):
    """A turnaround under 2^32 ps is kept as follow-up stamps, one at or over it is not."""
    env = SchedEnv(dut, seed=seed_of(dut) + 11, delay=(20, 60))
    await env.start(tick_cycles=16)
    await env.wait_sweep()
    session = 3
    env.turnarounds.extend(TURNAROUND_CASES)
    await start_sessions(env, [session], exchanges=len(TURNAROUND_CASES), bursts=1, spacing=1)
    await wait_quiet(env, [session])
    assert env.sessions[session].exchanges_done == len(TURNAROUND_CASES)

    # Each request carries the stamps of the exchange before it, or none
    requests = [data for _, data in env.requests if data["session"] == session]
    assert len(requests) == len(TURNAROUND_CASES), f"{len(requests)} requests"
    assert requests[0]["fu_valid"] == 0
    for index, (t1, delta) in enumerate(TURNAROUND_CASES[:-1]):
        seen = requests[index + 1]
        kept = delta < FU_DELTA_LIMIT
        wanted = (1, requests[index]["token"], t1, (t1 + delta) & MASK48) if kept else (0, 0, 0, 0)
        got = (seen["fu_valid"], seen["fu_token"], seen["fu_t1"], seen["fu_t4"])
        env.log.info("turnaround %#014x: request %d follow-up %s", delta, index + 1,
                     "kept" if got[0] else "none")
        assert got == wanted, f"case {index}: follow-up {got}, expected {wanted}"

    # The last exchange's stamps stay in the session window
    t1, delta = TURNAROUND_CASES[-1]
    follow_up = await env.read_follow_up(session)
    wanted = dict(token=requests[-1]["token"], valid=1, spare=0, t1=t1, t4=(t1 + delta) & MASK48)
    assert follow_up == wanted, f"window follow-up {follow_up}, expected {wanted}"
    env.assert_clean()


async def run_follow_up_dropped_in_window(dut):
    """A turnaround of 2^32 ps leaves the window's follow-up words at zero."""
    env = SchedEnv(dut, seed=seed_of(dut) + 12, delay=(20, 60))
    await env.start(tick_cycles=16)
    await env.wait_sweep()
    session = 4
    env.turnarounds.extend([(0x0000_1234_5678, 100), (0x0000_1234_5678, FU_DELTA_LIMIT)])
    await start_sessions(env, [session], exchanges=2, bursts=1, spacing=1)
    await wait_quiet(env, [session])
    follow_up = await env.read_follow_up(session)
    env.log.info("window follow-up after a turnaround of 2^32 ps: %s", follow_up)
    assert follow_up == dict(token=0, valid=0, spare=0, t1=0, t4=0), f"{follow_up}"
    env.assert_clean()


async def run_start_exchange_range(dut):
    """Exchanges of 0 and 33 to 63 are refused at the start and leave the session idle."""
    env = SchedEnv(dut, seed=seed_of(dut) + 13)
    await env.start()
    await env.wait_sweep()
    session = 6
    for exchanges in (0, 33, 63):
        err = await env.configure(session, exchanges=exchanges)
        assert not err, f"configuration with {exchanges} exchanges refused"
        err = await env.action(session, ACT_START)
        assert err, f"start with {exchanges} exchanges accepted"
        state = await env.read_state(session)
        assert state["state"] == SS_IDLE, f"state {state['state']} after a refused start"
        env.log.info("start with %d exchanges refused", exchanges)
    await start_sessions(env, [session], exchanges=32, bursts=1, spacing=1)
    env.log.info("start with 32 exchanges accepted")
    env.assert_clean()


async def action_within(env, session, code, limit, what):
    """Run a window action and fail if it is not answered within limit cycles."""
    task = cocotb.start_soon(env.action(session, code))
    await env.wait_for(task.done, limit=limit, what=f"the answer to {what}")
    return task.result()


async def wait_queued_at_head(env, session):
    """Wait until the session is queued and its entry has had time to reach the head."""
    for _ in range(200):
        state = await env.read_state(session)
        if state["state"] == SS_QUEUED:
            break
    assert state["state"] == SS_QUEUED and state["queued"] == 1, f"session {session}: {state}"
    await ClockCycles(env.dut.clk, 40)
    assert not int(env.dut.req_valid.value), "a request is offered with no result space"


async def run_abort_head_waits_for_space(dut):
    """An abort or delete of the session whose entry waits at the head for space is answered."""
    env = SchedEnv(dut, seed=seed_of(dut) + 14, delay=(20, 60), space=0)
    await env.start(tick_cycles=16)
    await env.wait_sweep()
    dut.space.value = 0

    # Abort and delete of a responder entry at the head
    for session, code in ((2, ACT_ABORT), (3, ACT_DELETE)):
        await start_sessions(env, [session], exchanges=2, bursts=1)
        await wait_queued_at_head(env, session)
        err = await action_within(env, session, code, 2000, f"action {code} of session {session}")
        assert not err, f"action {code} of session {session} refused"
        state = await env.read_state(session)
        wanted = SS_FREE if code == ACT_DELETE else SS_IDLE
        assert state["state"] == wanted and state["queued"] == 0 and state["gen"] == 1, \
            f"session {session} after action {code}: {state}"
        env.log.info("action %d of session %d at the head answered", code, session)

    # An initiator burst start at the head gives its averaging slot back
    if int(dut.HAS_INITIATOR.value):
        session = 4
        await start_sessions(env, [session], role=1, exchanges=3, bursts=1)
        await wait_queued_at_head(env, session)
        assert "claimed" in env.avg_owner, "no averaging slot claimed"
        mark = len(env.unreserves)
        assert not await action_within(env, session, ACT_ABORT, 2000, "the initiator abort")
        await ClockCycles(dut.clk, 5)
        assert "claimed" not in env.avg_owner, "averaging slot not returned"
        assert env.unreserves[mark:] == [], f"give-back {env.unreserves[mark:]} with none reserved"

    # With space back, only the re-started session and a new one are issued
    before = len(env.requests)
    dut.space.value = 4000
    await ClockCycles(dut.clk, 300)
    assert len(env.requests) == before, "an aborted entry was issued"
    await start_sessions(env, [2, 5], exchanges=1, bursts=1)
    await wait_quiet(env, [2, 5])
    issued = sorted(data["session"] for _, data in env.requests[before:])
    assert issued == [2, 5], f"sessions issued after the aborts: {issued}"
    await check_idle(env, [2, 5])
    env.assert_clean()


async def run_abort_head_space_race(dut):
    """Space returns around the cycle of an abort of the head's session."""
    env = SchedEnv(dut, seed=seed_of(dut) + 15, delay=(30, 80), space=0)
    await env.start(tick_cycles=16)
    await env.wait_sweep()
    session = 6
    for offset in range(-2, 6):
        dut.space.value = 0
        await start_sessions(env, [session], exchanges=1, bursts=1)
        await wait_queued_at_head(env, session)
        before = len(env.requests)
        task = cocotb.start_soon(env.action(session, ACT_ABORT))
        if offset < 0:
            dut.space.value = 4000
            await ClockCycles(dut.clk, -offset)
        else:
            await ClockCycles(dut.clk, offset)
            dut.space.value = 4000
        await env.wait_for(task.done, limit=4000, what="the abort")
        assert not task.result(), "abort refused"
        await wait_quiet(env, [])
        issued = len(env.requests) - before
        state = await env.read_state(session)
        env.log.info("space back at offset %d: %d request(s) before the abort", offset, issued)
        assert state["state"] == SS_IDLE and state["queued"] == 0, f"after the abort: {state}"
        await ClockCycles(dut.clk, 100)
        assert len(env.requests) - before == issued, "a request after the abort"
    env.assert_clean()


def give_backs(env, marks):
    returned = [count for _, count in env.returned[marks[0]:]]
    passed = [count for _, count in env.unreserves[marks[1]:]]
    return returned, passed


async def abort_and_give_back(env, session, unused, what):
    marks = (len(env.returned), len(env.unreserves))
    env.abort_unused = lambda ex: unused
    assert not await action_within(env, session, ACT_ABORT, 4000, what)
    await ClockCycles(env.dut.clk, 20)
    returned, passed = give_backs(env, marks)
    env.log.info("%s: matcher returned %s, scheduler gave back %s", what, returned, passed)
    wanted = [unused] if unused else []
    assert returned == wanted, f"{what}: the stand-in returned {returned}"
    assert passed == wanted, f"{what}: gave back {passed}, the matcher returned {returned}"
    env.abort_unused = lambda ex: 0


async def run_abort_give_back(dut):
    """Records come back only with a burst's credits, exactly as the matcher returns them."""
    env = SchedEnv(dut, seed=seed_of(dut) + 16, delay=(20, 60))
    await env.start(tick_cycles=16)
    await env.wait_sweep()

    # Live bursts aborted with some exchanges counted, the matcher naming any count
    cases = ((1, 4, 2, 2), (2, 3, 2, 0), (3, 4, 1, 4), (8, 32, 3, 33))
    for session, exchanges, frames, unused in cases:
        env.peer_frames = lambda rng, frames=frames: frames
        await start_sessions(env, [session], role=1, exchanges=exchanges, bursts=1)
        await env.wait_for(lambda: env.sessions[session].exchanges_done == frames,
                           what=f"session {session} local outcomes")
        await ClockCycles(dut.clk, 10)
        state = await env.read_state(session)
        assert state["count"] == frames, f"session {session}: {state}"
        await abort_and_give_back(env, session, unused,
                                  f"{exchanges} exchanges, {frames} counted")

    # A burst request in flight
    env.peer_frames = lambda rng: 0
    await start_sessions(env, [4], role=1, exchanges=4, bursts=1)
    await env.wait_for(lambda: 4 in env.live, what="the burst request")
    await ClockCycles(dut.clk, 5)
    state = await env.read_state(4)
    assert state["state"] == SS_FLIGHT, f"session 4: {state}"
    await abort_and_give_back(env, 4, 3, "burst request in flight")

    # A burst request that waits for its re-send
    env.noack_prob = 1.0
    await start_sessions(env, [5], role=1, exchanges=3, bursts=1, retry_limit=3, spacing=200)
    await env.wait_for(lambda: 5 in env.live and env.live[5]["state"] == "retry",
                       what="the re-send wait")
    await ClockCycles(dut.clk, 10)
    state = await env.read_state(5)
    assert state["state"] == SS_WAIT and state["retry"] == 1, f"session 5: {state}"
    await abort_and_give_back(env, 5, 2, "burst request waiting for its re-send")
    env.noack_prob = 0.0

    # A responder in flight gives nothing back
    env.delay = (400, 600)
    await start_sessions(env, [6], exchanges=2, bursts=1)
    await env.wait_for(lambda: 6 in env.live, what="the responder request")
    await abort_and_give_back(env, 6, 0, "responder in flight")
    env.delay = (20, 60)

    # A burst that ends at its duration gives back its missing exchanges once, with its credits
    env.peer_frames = lambda rng: 1
    marks = (len(env.returned), len(env.unreserves))
    await start_sessions(env, [7], role=1, exchanges=4, bursts=1, duration=10, period=100)
    await wait_quiet(env, [7])
    await ClockCycles(dut.clk, 20)
    returned, passed = give_backs(env, marks)
    assert returned == [3], f"the stand-in returned {returned} at the burst end"
    assert passed == [3], f"burst end gave back {passed}"
    env.assert_clean()


async def run_request_valid_in_reset(dut):
    """mac_req_valid is low from the first cycle of a reset, with a request waiting."""
    env = SchedEnv(dut, seed=seed_of(dut) + 17, ready_prob=0.0)
    await env.start(tick_cycles=16)
    await env.wait_sweep()
    await start_sessions(env, [1], exchanges=1, bursts=1)
    await env.wait_for(lambda: int(dut.req_valid.value) == 1, what="a request offered")
    await ClockCycles(dut.clk, 5)

    # Reset with the request still offered
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ReadOnly()
    valid = int(dut.req_valid.value)
    env.log.info("mac_req_valid in the first reset cycle: %d", valid)
    await ClockCycles(dut.clk, 2)
    assert valid == 0, "mac_req_valid high while rst_n is low"
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    env.forget()
    env.ready_prob = 1.0
    dut.rst_n.value = 1
    await env.wait_sweep()

    # Traffic runs again after the sweep
    await start_sessions(env, [1], exchanges=1, bursts=1)
    await wait_quiet(env, [1])
    await check_idle(env, [1])
    env.assert_clean()
