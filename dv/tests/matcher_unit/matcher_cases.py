"""Pipeline hazard scenarios shared by the matcher's full and responder-only suites."""
import os
from collections import deque

from matcher_env import (MEAS_DONE, MEAS_TX, OUT_BURST_END, OUT_NEXT, RXK_FRAME, RXK_REPORT,
                         TXK_ACK, TXS_ACKED, TXS_SENT, MatcherEnv)

COUNTER_NAMES = ["duplicate", "stale", "out_of_order", "no_burst", "join_unmatched", "protocol"]


class Tags:
    """Frame tags handed out in turn, skipping 0."""

    def __init__(self, first=1):
        self.value = first - 1

    def __call__(self):
        self.value = self.value % 255 + 1
        return self.value


def next_token(token):
    return token % 255 + 1


async def setup(dut, **kwargs):
    timeouts = {key: kwargs.pop(key) for key in ["xchg_timeout", "report_timeout"] if key in kwargs}
    env = MatcherEnv(dut, **kwargs)
    await env.start(**timeouts)
    await env.wait_sweep()
    return env


async def until(env, cycle):
    """Return in time to change what the stand-ins drive in the given cycle."""
    await env.wait_for(lambda: env.cycle >= cycle - 1, what=f"cycle {cycle}")


def release_accepts(env, start, gap=0):
    """Accept every record that waits, the first in cycle start, then one every gap + 1 cycles."""
    env.pending_accept = deque(start + index * (gap + 1) for index in range(len(env.pending_accept)))
    env.hold_accepts = False


def records_of(env, session):
    return [record for record in env.records if record["session"] == session]


def outcomes_of(env, session, kind=None):
    return [out for out in env.outcomes
            if out["session"] == session and (kind is None or out["kind"] == kind)]


def counter_change(env, before):
    after = env.counters()
    return {name: after[name] - before[name] for name in COUNTER_NAMES}


def no_change(env, before, what):
    change = counter_change(env, before)
    env.log.info("%s: counter changes %s", what, change)
    assert all(value == 0 for value in change.values()), f"{what}: counters moved {change}"


def responder(env, tags, session, token, t1, t4, txd_delay=2, rx_delay=4):
    tx_tag, rx_tag = tags(), tags()
    env.open(session, token)
    env.frame(tx_tag, MEAS_TX, t1)
    env.frame(rx_tag, MEAS_DONE, t4)
    env.txd(session, token, tx_tag, delay=txd_delay)
    env.rx(session, token, rx_tag, delay=rx_delay)
    return tx_tag, rx_tag


def requested(env, tag):
    return any(item[0] == "request" and item[4] == tag and item[2] != 2 for item in env.join_log)


def last_answer(env, tags):
    return max(item[1] for item in env.join_log if item[0] == "answer" and item[3] in tags)


# Responder scenarios, both builds

def record_waits(env):
    return bool(int(env.dut.rec_valid.value))


async def retire_beside_open(env, offsets):
    """A finished responder slot retires once the host takes its record, and an open of
    another session arrives a given number of cycles before or after the host takes it."""
    tags = Tags()
    token = 20
    for index, offset in enumerate(offsets):
        first, second = 1, 2
        env.hold_records = True
        responder(env, tags, first, token, 1000 + index, 2000 + index)
        await env.wait_for(lambda: record_waits(env) and
                           len(outcomes_of(env, first)) == index + 1, what="first record")
        await env.idle(4)
        release = env.cycle + 8
        steps = sorted([(release, "record"), (release + offset, "open")])
        for cycle, step in steps:
            await until(env, cycle)
            if step == "record":
                env.hold_records = False
            else:
                responder(env, tags, second, token, 3000 + index, 4000 + index, txd_delay=1,
                          rx_delay=2)
        await env.wait_for(lambda: len(records_of(env, second)) == index + 1 and
                           env.credits == 2 * (index + 1), what="second record")
        got = records_of(env, second)[-1]
        env.log.info("open %+d cycles from the record: expected COMPLETE t1 %d t4 %d, seen "
                     "%s t1 %d t4 %d", offset, 3000 + index, 4000 + index, got["status"],
                     got["t1"], got["t4"])
        assert got["status"] == "COMPLETE" and got["token"] == token
        assert got["t1"] == 3000 + index and got["t4"] == 4000 + index
        assert records_of(env, first)[-1]["status"] == "COMPLETE"
        token = next_token(token)
    assert env.counters()["protocol"] == 0, env.counters()


async def fill_slots(env, tags, sessions, initiator):
    """Occupy fifteen slots: responder exchanges, or in the full build seven burst requests
    and one responder exchange, none of which gets an event."""
    if initiator:
        for session in sessions[:7]:
            env.open(session, 60, role=1, exchanges=2, avg_slot=session % 8)
        env.open(sessions[7], 60)
    else:
        for session in sessions[:15]:
            env.open(session, 60)
    await env.wait_for(lambda: not env.opens, what="occupying opens")
    await env.idle(20)


async def retire_beside_open_full(env, offsets, initiator):
    """Every slot busy, one of them a finished exchange whose record the host holds off. Its
    credit comes back on retirement, and the scheduler's next open arrives 1 to 3 cycles later;
    it must find the slot that retired."""
    tags = Tags(100)
    owner = 0
    newcomer = 9 if initiator else 20
    occupants = list(range(1, 9)) if initiator else list(range(21, 36))
    await fill_slots(env, tags, occupants, initiator)
    token = 30
    credits = env.credits
    for index, offset in enumerate(offsets):
        env.hold_records = True
        responder(env, tags, owner, token, 500 + index, 600 + index)
        await env.wait_for(lambda: record_waits(env) and
                           len(outcomes_of(env, owner)) == index + 1, what="owner record")
        await env.idle(4)
        logged = len(env.credit_log)
        env.hold_records = False
        await env.wait_for(lambda: len(env.credit_log) > logged, what="owner credit")
        credit_cycle = env.credit_log[-1][0]
        await until(env, credit_cycle + offset)
        responder(env, tags, newcomer, token, 700 + index, 800 + index, txd_delay=1, rx_delay=1)
        await env.wait_for(lambda: len(records_of(env, newcomer)) == index + 1 and
                           env.credits == credits + 2 * (index + 1), what="newcomer record")
        got = records_of(env, newcomer)[-1]
        env.log.info("open %d cycles after the credit: expected COMPLETE, seen %s, protocol %d",
                     offset, got["status"], env.counters()["protocol"])
        assert got["status"] == "COMPLETE" and got["t1"] == 700 + index and got["t4"] == 800 + index
        assert env.counters()["protocol"] == 0
        token = next_token(token)

    # Abort the occupants, which must give their records and credits back
    for session in occupants:
        env.abort(session)
    want = credits + 2 * len(offsets) + 15
    await env.wait_for(lambda: env.abort_done == len(occupants) and env.credits == want,
                       limit=20000, what="occupants aborted")
    aborted = [r for r in env.records if r["session"] in occupants]
    assert len(aborted) == len(occupants) and all(r["status"] == "ABORTED" for r in aborted)
    assert env.counters()["protocol"] == 0


async def eval_beside_retire(env, offsets):
    """A responder session's next exchange is evaluated to its end around the cycle that its
    previous exchange's slot retires, which is when the host takes that slot's record. The session's row must keep the evaluation's update:
    the finished token is the session's last, and the next open is not a protocol error."""
    tags = Tags(40)
    session = 3
    token = 10
    done = 0
    for offset in offsets:
        env.hold_records = True
        responder(env, tags, session, token, 100 * token, 100 * token + 1)
        done += 1
        await env.wait_for(lambda: record_waits(env) and
                           len(outcomes_of(env, session)) == done, what="older record")
        second = next_token(token)
        env.hold_answers = True
        tx_tag, rx_tag = responder(env, tags, session, second, 100 * second, 100 * second + 1,
                                   txd_delay=1, rx_delay=2)
        done += 1
        await env.wait_for(lambda: requested(env, tx_tag) and requested(env, rx_tag),
                           what="claims of the newer exchange")
        await env.idle(4)
        release = env.cycle + 6
        steps = sorted([(release, "answers"), (release + offset, "record")])
        for cycle, step in steps:
            await until(env, cycle)
            if step == "record":
                env.hold_records = False
            else:
                env.hold_answers = False
        await env.wait_for(lambda: len(records_of(env, session)) == done and
                           env.credits == done, what="newer record")
        await env.idle(10)
        got = records_of(env, session)[-1]
        assert got["status"] == "COMPLETE" and got["token"] == second, got

        # Classify one event of each token against the row
        before = env.counters()
        env.rx(session, second, tags(), delay=1)
        env.rx(session, token, tags(), delay=2)
        env.txd(session, next_token(next_token(second)), tags(), delay=3)
        await env.idle(40)
        change = counter_change(env, before)
        env.log.info("retirement %+d cycles from the answers: expected one duplicate, one stale "
                     "and one out of order, seen %s", offset, change)
        assert change == {"duplicate": 1, "stale": 1, "out_of_order": 1, "no_burst": 0,
                          "join_unmatched": 0, "protocol": 0}, change
        token = next_token(second)
    assert all(r["status"] == "COMPLETE" for r in records_of(env, session))


# Timeout lateness under a flood of discarded MAC events

# Cycles from an open to its slot's stamp (the open waits behind one sweep check and the
# longest command, an abort of 16 cycles, and acts two cycles after it issues), and from a
# slot's end to its record on the port (a sweep check, the longest command, the record pass
# and the emitter's read of four data words)
OPEN_TO_STAMP = 24
END_TO_RECORD = 32


def timeout_late_bound(timeout):
    """Cycles past the timeout, counted from the open, by which the TIMEOUT record must be
    presented: the specification's 3 x 2^G + 340 cycles from the timeout to the slot's end,
    with the open's and the record's own latency added. MATCHER_TIMEOUT_LATE overrides it."""
    shift = 2
    while timeout >> shift >= 128:
        shift += 1
    slack = os.environ.get("MATCHER_TIMEOUT_LATE")
    if slack is not None:
        return int(slack)
    return 3 * (1 << shift) + 340 + OPEN_TO_STAMP + END_TO_RECORD


async def hold_reports(env, tags, sessions):
    """Give each session a live burst with two exchanges waiting for their reports."""
    for session in sessions:
        env.open(session, 50, role=1, exchanges=3, avg_slot=session % 8)
        env.txd(session, 50, tags(), status=TXS_ACKED, delay=2)
    await env.wait_for(lambda: not env.opens and not env.txd_queue, what="burst requests")
    await env.idle(20)
    for token in (100, 101):
        for session in sessions:
            rx_tag, tx_tag = tags(), tags()
            env.frame(rx_tag, MEAS_DONE, 1000 * token + session)
            env.frame(tx_tag, MEAS_TX, 1000 * token + session + 40)
            env.rx(session, token, rx_tag, kind=RXK_FRAME, delay=1)
            env.txd(session, token, tx_tag, kind=TXK_ACK, status=TXS_SENT, delay=3)
        await env.wait_for(lambda: all(len(outcomes_of(env, session, OUT_NEXT)) == token - 99
                                       for session in sessions), what="local outcomes")
    await env.idle(20)


async def finish_reports(env, tags, sessions):
    """Close the bursts of hold_reports and send both reports; both exchanges complete."""
    for session in sessions:
        env.close(session)
        env.rx(session, 102, tags(), kind=RXK_REPORT, fu=(100, 11, 22), delay=5)
        env.rx(session, 103, tags(), kind=RXK_REPORT, fu=(101, 33, 44), delay=9)
    await env.wait_for(lambda: all(outcomes_of(env, session, OUT_BURST_END) for session in sessions),
                       what="burst ends")
    for session in sessions:
        status = {r["token"]: (r["status"], r["t1"], r["t4"]) for r in records_of(env, session)}
        assert status == {100: ("COMPLETE", 11, 22), 101: ("COMPLETE", 33, 44)}, status


async def timeout_under_flood(env, timeout, round_index, timed, spare, report_session=None):
    """Responder slots get no event and time out while both MAC ports carry a discarded event
    in every cycle they can take one. With a report session, half the RX events are follow-ups
    for a session with two report-awaiting exchanges, which read both candidates."""
    tags = Tags(200)
    bound = timeout_late_bound(timeout)
    env.dut.xchg_timeout.value = timeout
    await env.idle(5)
    before = env.counters()
    token = 9 + 20 * round_index

    # Queue more discarded events than the ports can take in the whole window
    span = timeout + bound + 4 * len(timed) + 200
    for index in range(span):
        env.txd(spare, 200, tags(), delay=0)
        if report_session is not None and index % 2:
            env.rx(report_session, 103, tags(), kind=RXK_REPORT, fu=(200, 1, 2), delay=0)
        elif index % 2:
            env.rx(timed[0], token - 1, tags(), delay=0)
        else:
            env.rx(spare, 201, tags(), delay=0)
    await env.idle(40)

    # Open the slots that will time out, with the ports already busy
    queued = len(env.txd_queue) + len(env.rx_queue)
    done = {session: len(records_of(env, session)) for session in timed}
    opened = {}
    start = env.cycle
    for session in timed:
        opened[session] = env.cycle + 1
        env.open(session, token)
        await env.idle(3)
    await env.wait_for(lambda: all(len(records_of(env, session)) > done[session]
                                   for session in timed), limit=span + 4000,
                       what="timeout records")
    taken = queued - len(env.txd_queue) - len(env.rx_queue)
    lates = {}
    for session in timed:
        record = records_of(env, session)[-1]
        assert record["status"] == "TIMEOUT" and record["token"] == token, record
        lates[session] = record["cycle"] - opened[session] - timeout
    env.log.info("timeout %d: expected each TIMEOUT record 1 to %d cycles past the timeout, seen "
                 "%d to %d over %d slots; %d flood events taken in %d cycles", timeout, bound,
                 min(lates.values()), max(lates.values()), len(timed), taken, env.cycle - start)
    assert env.txd_queue and env.rx_queue, "the flood ran dry before the records"
    assert taken > 0, "no flood event was taken"
    for session, late in lates.items():
        assert 1 <= late <= bound, f"session {session}: record {late} past the timeout, bound {bound}"

    # Drop the rest of the flood
    for queue in (env.txd_queue, env.rx_queue):
        del queue[1:]
    await env.idle(20)
    change = counter_change(env, before)
    assert change["protocol"] == 0 and change["join_unmatched"] == 0, change


# Timeout bounds with a tick of at least four cycles

# The earliest an open can take its stamp: it issues in the cycle after it is given and acts
# two cycles later
OPEN_TO_EARLIEST_STAMP = 3


def timeout_shift(timeout):
    """The tick's shift G: the smallest of at least 2 that brings the timeout below 128."""
    shift = 2
    while timeout >> shift >= 128:
        shift += 1
    return shift


def timeout_window(timeout):
    """Cycles from an open to its TIMEOUT record, as (earliest, latest). The slot ends no sooner
    than the timeout + 1 after its stamp and no later than 3 x 2^G + 340 past the timeout; the
    open's and the record's own latency widen the window."""
    early = timeout + 1 + OPEN_TO_EARLIEST_STAMP
    late = timeout + 3 * (1 << timeout_shift(timeout)) + 340 + OPEN_TO_STAMP + END_TO_RECORD
    return early, late


async def timeouts_in_window(env, timeout, sessions, token, gap=1, what="timeouts"):
    """Open a responder exchange that gets no event on each session, gap cycles apart, and
    check that each ends TIMEOUT inside the window of timeout_window."""
    early, late = timeout_window(timeout)
    env.dut.xchg_timeout.value = timeout
    await env.idle(2)
    done = {session: len(records_of(env, session)) for session in sessions}
    opened = {}
    for session in sessions:
        opened[session] = env.cycle + 1
        env.open(session, token)
        await env.idle(gap)
    limit = late + 200
    try:
        await env.wait_for(lambda: all(len(records_of(env, session)) > done[session]
                                       for session in sessions), limit=limit,
                           what="TIMEOUT records")
    except AssertionError:
        seen = {session: [(r["status"], r["cycle"] - opened[session])
                          for r in records_of(env, session)[done[session]:]]
                for session in sessions}
        raise AssertionError(f"{what}, timeout {timeout}: expected a TIMEOUT record {early} to "
                             f"{late} cycles after each open; seen by cycle {env.cycle} "
                             f"(session: status, cycles after the open) {seen}") from None
    spans = {}
    for session in sessions:
        record = records_of(env, session)[done[session]]
        assert record["status"] == "TIMEOUT" and record["token"] == token, record
        spans[session] = record["cycle"] - opened[session]
    env.log.info("%s, timeout %d (G %d): expected records %d to %d cycles after their opens, "
                 "seen %d to %d", what, timeout, timeout_shift(timeout), early, late,
                 min(spans.values()), max(spans.values()))
    for session, span in spans.items():
        assert early <= span <= late, \
            f"{what}: session {session} record {span} cycles after its open, window {early} to {late}"
    return spans


async def timeout_edges(env, timeouts, sessions, first_token):
    """Exchange timeouts at the edges of the tick's shift, each on staggered slots."""
    token = first_token
    for timeout in timeouts:
        await timeouts_in_window(env, timeout, sessions, token, gap=1,
                                 what=f"timeout {timeout} at a shift edge")
        await env.wait_for(lambda: not env.pending_accept, what="acceptances")
        await env.idle(20)
        token = next_token(token)


async def timeouts_while_held(env, timeout, sessions, token, hold, gap):
    """The host holds off every acceptance for hold cycles while responder slots with the given
    exchange timeout are opened gap cycles apart. Each still ends TIMEOUT inside its window."""
    tags = Tags(150)
    env.hold_accepts = True
    responder(env, tags, sessions[0], token, 777, 888)
    await env.wait_for(lambda: records_of(env, sessions[0]), what="held record")
    held_from = env.cycle
    accepted = len(env.accepts)
    await timeouts_in_window(env, timeout, sessions[1:], next_token(token), gap=gap,
                             what="timeouts with acceptances held")
    assert len(env.accepts) == accepted, "a record was accepted while acceptances were held"
    await until(env, held_from + hold)
    env.log.info("acceptances held for %d cycles, %d records wait", env.cycle - held_from,
                 len(env.pending_accept))
    env.dut.xchg_timeout.value = 2000
    release_accepts(env, env.cycle + 2)
    await env.wait_for(lambda: not env.pending_accept, what="acceptances")
