"""MAC, matcher, host and averaging stand-ins around the scheduler."""
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

OUT_NEXT, OUT_RETRY, OUT_BURST_END = 0, 1, 2
WIN_READ, WIN_WRITE, WIN_ACTION = 0, 1, 2
ACT_START, ACT_ABORT, ACT_DELETE = 1, 2, 3
SS_FREE, SS_IDLE, SS_WAIT, SS_QUEUED, SS_FLIGHT, SS_LIVE, SS_CLOSE = range(7)
XCHG_SLOTS = 16
AVG_SLOTS = 8
MASK48 = (1 << 48) - 1
FU_DELTA_LIMIT = 1 << 32


def next_token(token):
    return 1 if token == 255 else token + 1


def cfg_words(period=100, duration=0, retry_limit=2, spacing=2, exchanges=2, role=0, asap=1,
              bursts=1, fmt=0x5A):
    word0 = (period & 0xFFFF) | ((duration & 0xFFF) << 16) | ((retry_limit & 0xF) << 28)
    word1 = ((spacing & 0xFF) | ((exchanges & 0x3F) << 8) | ((role & 1) << 14)
             | ((asap & 1) << 15) | ((bursts & 0xFF) << 16) | ((fmt & 0xFF) << 24))
    return word0, word1


def kept_follow_up(fu):
    """The stamps a session keeps: none once t4 - t1 needs more than 32 bits."""
    if fu is None or (fu[2] - fu[1]) & MASK48 >= FU_DELTA_LIMIT:
        return None
    return fu


def decode_follow_up(word4, word5, word6, word7):
    return {
        "token": word4 & 0xFF,
        "valid": (word4 >> 8) & 1,
        "spare": word4 >> 9,
        "t1": word5 | ((word6 & 0xFFFF) << 32),
        "t4": (word6 >> 16) | (word7 << 16),
    }


def decode_state(word2, word3):
    return {
        "state": word2 & 7,
        "gen": (word2 >> 3) & 0xF,
        "queued": (word2 >> 7) & 1,
        "token": (word2 >> 8) & 0xFF,
        "count": (word2 >> 16) & 0x3F,
        "retries_left": (word2 >> 22) & 0xF,
        "retry": (word2 >> 26) & 1,
        "avg_slot": (word2 >> 27) & 7,
        "linked": (word2 >> 30) & 1,
        "burst_seq": word3 & 0xFFFF,
        "burst_start": word3 >> 16,
    }


class Session:
    """What the testbench expects of one session."""

    def __init__(self, index):
        self.index = index
        self.token = 0
        self.gen = 0
        self.cfg = None
        self.fu = None
        self.running = False
        self.burst_seq = 0
        self.count = 0
        self.exchanges_done = 0
        self.bursts_done = 0
        self.requests = 0


class SchedEnv:
    """Drives every port at the falling edge and samples transfers in the read-only phase."""

    def __init__(self, dut, seed=1, ready_prob=1.0, noack_prob=0.0, delay=(20, 200),
                 peer_frames=None, abort_delay=(3, 20), space=4000):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ready_prob = ready_prob
        self.noack_prob = noack_prob
        self.delay = delay
        self.peer_frames = peer_frames
        self.abort_delay = abort_delay
        self.space = space
        self.num_sessions = int(dut.NUM_SESSIONS.value)
        self.sessions = [Session(i) for i in range(self.num_sessions)]
        self.cycle = 0
        self.log = dut._log
        self.errors = []
        # Matcher stand-in
        self.slots_free = XCHG_SLOTS
        self.live = {}
        self.outq = []
        self.presented = None
        self.credit_returns = deque()
        # Unused records the stand-in returns with an aborted burst's credits, as a function
        # of the burst, and every nonzero return as (cycle, records)
        self.abort_unused = lambda ex: 0
        self.returned = []
        self.abort_at = None
        self.close_at = None
        # Host window
        self.win_queue = deque()
        self.win_current = None
        # Averaging slots
        self.avg_owner = [None] * AVG_SLOTS
        self.requests = []
        self.opens = 0
        # Result space reservations and give-backs, as (cycle, count)
        self.reserves = []
        self.unreserves = []
        self.running = False
        # Responder stamps (t1, t4 - t1) to answer with, in order, before random ones
        self.turnarounds = deque()

    # Start and reset
    async def start(self, tick_cycles=64):
        dut = self.dut
        Clock(dut.clk, 2, unit="ns").start()
        dut.cfg_enable.value = 1
        dut.cfg_tick_cycles.value = tick_cycles
        for name in ["req_ready", "out_valid", "out_session", "out_gen", "out_token",
                     "out_kind", "out_fu_valid", "out_fu_t1", "out_fu_t4", "close_ready",
                     "abort_ready", "credit_valid", "credit_count", "credit_records", "win_req",
                     "win_op",
                     "win_addr", "win_wdata", "avg_claim_ready", "avg_claim_slot"]:
            getattr(dut, name).value = 0
        dut.space.value = self.space
        await self.reset()
        if not self.running:
            self.running = True
            cocotb.start_soon(self._run())

    async def reset(self, cycles=3):
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    async def wait_sweep(self):
        start = self.cycle
        await RisingEdge(self.dut.clk)
        while int(self.dut.sweep_busy.value):
            await RisingEdge(self.dut.clk)
        self.log.info("sweep done after %d cycles", self.cycle - start)
        return self.cycle - start

    def check(self, condition, message):
        if not condition:
            self.errors.append(f"cycle {self.cycle}: {message}")
            self.log.error("cycle %d: %s", self.cycle, message)

    def assert_clean(self):
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"

    # Host window
    async def win(self, op, session, word, data=0):
        done = cocotb.triggers.Event()
        item = {"op": op, "addr": (session << 3) | word, "data": data, "done": done}
        self.win_queue.append(item)
        await done.wait()
        await RisingEdge(self.dut.clk)
        return item["rdata"], item["err"]

    async def configure(self, session, **fields):
        word0, word1 = cfg_words(**fields)
        _, err0 = await self.win(WIN_WRITE, session, 0, word0)
        _, err1 = await self.win(WIN_WRITE, session, 1, word1)
        self.sessions[session].cfg = dict(cfg_words_fields(fields))
        return err0 or err1

    async def action(self, session, code):
        _, err = await self.win(WIN_ACTION, session, 0, code)
        entry = self.sessions[session]
        if not err and code == ACT_START:
            entry.running = True
            entry.burst_seq = 0
            entry.count = 0
        if not err and code in (ACT_ABORT, ACT_DELETE):
            entry.gen = (entry.gen + 1) % 16
            entry.running = False
            entry.fu = None
        return err

    async def read_state(self, session):
        word2, _ = await self.win(WIN_READ, session, 2)
        word3, _ = await self.win(WIN_READ, session, 3)
        return decode_state(word2, word3)

    async def read_follow_up(self, session):
        words = [(await self.win(WIN_READ, session, word))[0] for word in range(4, 8)]
        return decode_follow_up(*words)

    async def wait_for(self, condition, limit=200000, what="condition"):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"timed out waiting for {what}")

    def busy(self):
        return bool(self.live) or bool(self.outq) or self.presented is not None

    def forget(self):
        """Drop everything in flight, as a reset of the scheduler and its neighbours does."""
        self.sessions = [Session(i) for i in range(self.num_sessions)]
        self.slots_free = XCHG_SLOTS
        self.live = {}
        self.outq = []
        self.presented = None
        self.credit_returns.clear()
        self.abort_at = None
        self.close_at = None
        self.avg_owner = [None] * AVG_SLOTS

    # Matcher stand-in
    def _schedule(self, when, outcome):
        self.outq.append((when, outcome))

    def _open(self, data):
        session = data["session"]
        entry = self.sessions[session]
        retry = data["retry"]
        role = data["role"]
        cfg = entry.cfg
        self.opens += 1
        self.check(data["token"] == next_token(entry.token),
                   f"session {session} token {data['token']} after {entry.token}")
        entry.token = data["token"]
        self.check(data["gen"] == entry.gen,
                   f"session {session} opened with generation {data['gen']}, expected {entry.gen}")
        self.check(entry.running, f"session {session} issued while stopped")
        self.check(data["format"] == cfg["fmt"], f"session {session} format {data['format']}")
        self.check(role == cfg["role"], f"session {session} role {role}")
        if not data["fu_valid"]:
            self.check((data["fu_token"], data["fu_t1"], data["fu_t4"]) == (0, 0, 0),
                       f"session {session} request without follow-up carries stamps")
        if retry:
            ex = self.live.get(session)
            self.check(ex is not None and ex["state"] == "retry",
                       f"session {session} re-send without a retry-wait slot")
            if ex is None:
                return
            ex["token"] = data["token"]
            ex["retries_left"] = data["retries_left"]
            ex["state"] = "wait"
        else:
            self.check(session not in self.live, f"session {session} issued twice")
            need = 2 if role else 1
            self.check(self.slots_free >= need, "open without a matcher slot credit")
            self.slots_free -= need
            if role == 0:
                entry.burst_seq += 1 if entry.count == 0 else 0
            else:
                entry.burst_seq += 1
            self.check(data["burst_seq"] == entry.burst_seq,
                       f"session {session} burst_seq {data['burst_seq']}, expected {entry.burst_seq}")
            if role == 0:
                self.check(data["fu_valid"] == int(entry.fu is not None),
                           f"session {session} follow-up valid {data['fu_valid']}")
                if entry.fu is not None and data["fu_valid"]:
                    self.check((data["fu_token"], data["fu_t1"], data["fu_t4"]) == entry.fu,
                               f"session {session} follow-up stamps differ")
            else:
                self.check(data["exchanges"] == cfg["exchanges"],
                           f"session {session} open_exchanges {data['exchanges']}")
                owner = self.avg_owner[data["avg_slot"]]
                self.check(owner == "claimed",
                           f"session {session} burst with averaging slot {data['avg_slot']} of {owner}")
                self.avg_owner[data["avg_slot"]] = session
            ex = {"session": session, "gen": data["gen"], "token": data["token"], "role": role,
                  "retries_left": data["retries_left"], "state": "wait", "avg": data["avg_slot"],
                  "exchanges": data["exchanges"], "pending": 0, "closed": False}
            self.live[session] = ex
        self._answer_send(self.live[session])

    def _answer_send(self, ex):
        when = self.cycle + self.rng.randint(*self.delay)
        if self.rng.random() < self.noack_prob:
            if ex["retries_left"] > 0:
                ex["state"] = "retry_pending"
                self._schedule(when, {"kind": OUT_RETRY, "ex": ex})
            elif ex["role"] == 0:
                self._schedule(when, {"kind": OUT_NEXT, "ex": ex, "fu": None, "end": True})
            else:
                ex["closed"] = True
                self._schedule(when, {"kind": OUT_BURST_END, "ex": ex, "end": True})
        elif ex["role"] == 0:
            if self.turnarounds:
                t1, delta = self.turnarounds.popleft()
                fu = (ex["token"], t1, (t1 + delta) & MASK48)
            else:
                t1 = self.rng.getrandbits(48)
                t4 = (t1 + self.rng.randint(1000, 100000)) & MASK48
                fu = (ex["token"], t1, t4) if self.rng.random() < 0.9 else None
            self._schedule(when, {"kind": OUT_NEXT, "ex": ex, "fu": fu, "end": True})
        else:
            # Peer frames of a live burst, each with its local outcome
            frames = ex["exchanges"]
            if self.peer_frames is not None:
                frames = min(frames, self.peer_frames(self.rng))
            step = when
            for _ in range(frames):
                step += self.rng.randint(*self.delay)
                ex["pending"] += 1
                self._schedule(step, {"kind": OUT_NEXT, "ex": ex, "frame": True})

    def _deliver(self, outcome):
        ex = outcome["ex"]
        entry = self.sessions[ex["session"]]
        kind = outcome["kind"]
        if kind == OUT_RETRY:
            ex["state"] = "retry"
        elif kind == OUT_NEXT and ex["role"] == 0:
            entry.exchanges_done += 1
            entry.count += 1
            entry.fu = kept_follow_up(outcome["fu"])
            self._retire(ex)
        elif kind == OUT_NEXT:
            ex["pending"] -= 1
            ex["counted"] = ex.get("counted", 0) + 1
            entry.exchanges_done += 1
            self._maybe_end_burst(ex)
        else:
            self._retire(ex)
            entry.bursts_done += 1
        if ex["role"] == 0 and kind == OUT_NEXT:
            cfg = entry.cfg
            if entry.count >= cfg["exchanges"]:
                entry.count = 0
                entry.bursts_done += 1

    def _maybe_end_burst(self, ex):
        if ex["closed"] and ex["pending"] == 0 and not ex.get("ending"):
            ex["ending"] = True
            self._schedule(self.cycle + self.rng.randint(1, 10),
                           {"kind": OUT_BURST_END, "ex": ex, "end": True})

    def _retire(self, ex):
        if self.live.get(ex["session"]) is ex:
            del self.live[ex["session"]]
        if ex["role"]:
            self.credit_returns.append((2, ex["exchanges"] - ex.get("counted", 0)))
            self.avg_owner[ex["avg"]] = None
        else:
            self.credit_returns.append(1)

    def _abort(self, session):
        ex = self.live.pop(session, None)
        keep = []
        for when, outcome in self.outq:
            if outcome["ex"]["session"] == session and outcome is not self.presented:
                continue
            keep.append((when, outcome))
        self.outq = keep
        if ex is not None:
            if ex["role"]:
                self.credit_returns.append((2, self.abort_unused(ex)))
                self.avg_owner[ex["avg"]] = None
            else:
                self.credit_returns.append(1)

    # Cycle loop
    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self._drive()
            await ReadOnly()
            self._sample()

    def _drive(self):
        dut = self.dut
        rng = self.rng
        dut.req_ready.value = int(rng.random() < self.ready_prob)

        # Outcome held until taken
        if self.presented is None:
            due = [item for item in self.outq if item[0] <= self.cycle]
            if due:
                item = min(due, key=lambda entry: entry[0])
                self.outq.remove(item)
                self.presented = item[1]
        if self.presented is not None:
            outcome = self.presented
            ex = outcome["ex"]
            fu = outcome.get("fu")
            dut.out_valid.value = 1
            dut.out_session.value = ex["session"]
            dut.out_gen.value = ex["gen"]
            dut.out_token.value = ex["token"]
            dut.out_kind.value = outcome["kind"]
            dut.out_fu_valid.value = int(fu is not None)
            dut.out_fu_t1.value = fu[1] if fu else 0
            dut.out_fu_t4.value = fu[2] if fu else 0
        else:
            dut.out_valid.value = 0

        # Credits one return per cycle
        if self.credit_returns:
            count = self.credit_returns.popleft()
            records = 0
            if isinstance(count, tuple):
                count, records = count
            self.slots_free += count
            dut.credit_valid.value = 1
            dut.credit_count.value = count
            dut.credit_records.value = records
            if records:
                self.returned.append((self.cycle, records))
        else:
            dut.credit_valid.value = 0
            dut.credit_records.value = 0

        # Abort and close answered after a delay
        dut.abort_ready.value = int(self.abort_at is not None and self.abort_at <= self.cycle)
        dut.close_ready.value = int(self.close_at is not None and self.close_at <= self.cycle)

        # Averaging slots
        free = [slot for slot, owner in enumerate(self.avg_owner) if owner is None]
        dut.avg_claim_ready.value = int(bool(free))
        dut.avg_claim_slot.value = free[0] if free else 0

        # Host window request held until ack
        if self.win_current is None and self.win_queue:
            self.win_current = self.win_queue.popleft()
        if self.win_current is not None:
            dut.win_req.value = 1
            dut.win_op.value = self.win_current["op"]
            dut.win_addr.value = self.win_current["addr"]
            dut.win_wdata.value = self.win_current["data"]
        else:
            dut.win_req.value = 0

    def _sample(self):
        dut = self.dut
        sweep = int(dut.sweep_busy.value)
        req_valid = int(dut.req_valid.value)
        if sweep:
            self.check(not req_valid, "request during the sweep")
            self.check(not int(dut.win_ack.value), "window ack during the sweep")

        # Request taken by the MAC
        fire = req_valid and int(dut.req_ready.value)
        self.check(int(dut.open_valid.value) == fire, "open_valid differs from the MAC transfer")
        if fire:
            data = {
                "session": int(dut.req_session.value),
                "token": int(dut.req_token.value),
                "role": int(dut.req_role.value),
                "format": int(dut.req_format.value),
                "fu_valid": int(dut.req_fu_valid.value),
                "fu_token": int(dut.req_fu_token.value),
                "fu_t1": int(dut.req_fu_t1.value),
                "fu_t4": int(dut.req_fu_t4.value),
                "gen": int(dut.open_gen.value),
                "retry": int(dut.open_retry.value),
                "retries_left": int(dut.open_retries_left.value),
                "burst_seq": int(dut.open_burst_seq.value),
                "exchanges": int(dut.open_exchanges.value),
                "avg_slot": int(dut.open_avg_slot.value),
            }
            self.check(data["session"] == int(dut.open_session.value), "open names another session")
            self.check(data["token"] == int(dut.open_token.value), "open names another token")
            self.requests.append((self.cycle, data))
            self.sessions[data["session"]].requests += 1
            self._open(data)

        # Outcome taken
        if self.presented is not None and int(dut.out_ready.value):
            outcome = self.presented
            self.presented = None
            if self.live.get(outcome["ex"]["session"]) is outcome["ex"]:
                self._deliver(outcome)

        # Abort handshake
        if int(dut.abort_valid.value):
            session = int(dut.abort_session.value)
            if self.abort_at is None:
                self.abort_at = self.cycle + self.rng.randint(*self.abort_delay)
            elif int(dut.abort_ready.value):
                self._abort(session)
                self.abort_at = None
        if int(dut.close_valid.value):
            session = int(dut.close_session.value)
            if self.close_at is None:
                self.close_at = self.cycle + self.rng.randint(1, 8)
            elif int(dut.close_ready.value):
                ex = self.live.get(session)
                if ex is not None and ex["role"]:
                    ex["closed"] = True
                    self._maybe_end_burst(ex)
                self.close_at = None

        # Result space
        if int(dut.reserve_valid.value):
            self.reserves.append((self.cycle, int(dut.reserve_count.value)))
        if int(dut.unreserve_valid.value):
            self.unreserves.append((self.cycle, int(dut.unreserve_count.value)))

        # Averaging claims and returns
        if int(dut.avg_claim_valid.value) and int(dut.avg_claim_ready.value):
            slot = int(dut.avg_claim_slot.value)
            self.check(self.avg_owner[slot] is None, f"averaging slot {slot} claimed twice")
            self.avg_owner[slot] = "claimed"
        if int(dut.avg_free_valid.value):
            slot = int(dut.avg_free_slot.value)
            self.check(self.avg_owner[slot] is not None, f"free of unclaimed averaging slot {slot}")
            self.avg_owner[slot] = None

        # Host window answer
        if self.win_current is not None and int(dut.win_ack.value):
            item = self.win_current
            item["rdata"] = int(dut.win_rdata.value)
            item["err"] = int(dut.win_err.value)
            self.win_current = None
            item["done"].set()


def cfg_words_fields(fields):
    defaults = dict(period=100, duration=0, retry_limit=2, spacing=2, exchanges=2, role=0,
                    asap=1, bursts=1, fmt=0x5A)
    defaults.update(fields)
    return defaults
