"""MAC, frame-table, scheduler and host stand-ins around the matcher."""
import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

# Status and kind codes
TXS_ACKED, TXS_NO_ACK, TXS_FAILED, TXS_SENT = 0, 1, 2, 3
TXK_FRAME, TXK_ACK = 0, 1
RXK_RESPONSE, RXK_FRAME, RXK_REPORT = 0, 1, 2
OUT_NEXT, OUT_RETRY, OUT_BURST_END = 0, 1, 2
MEAS_NONE, MEAS_DONE, MEAS_INVALID, MEAS_DROP_INCMP, MEAS_TX = 0, 2, 3, 10, 11
JOIN_CLAIM_RX, JOIN_CLAIM_TX, JOIN_CANCEL = 0, 1, 2
XST = {0: "COMPLETE", 1: "FAILED", 2: "TIMEOUT", 3: "INVALID", 4: "NO_REPORT",
       5: "ABORTED", 6: "TB_STEP"}
MASK48 = (1 << 48) - 1


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def decode_record(value):
    return {
        "rtype": field(value, 0, 4),
        "status": XST[field(value, 4, 4)],
        "session": field(value, 8, 8),
        "token": field(value, 16, 8),
        "role": field(value, 24, 1),
        "toa_valid": field(value, 25, 1),
        "toa_chain": field(value, 26, 2),
        "retries": field(value, 28, 4),
        "t1": field(value, 32, 48),
        "t2": field(value, 80, 48),
        "t3": field(value, 128, 48),
        "t4": field(value, 176, 48),
        "los": field(value, 224, 8),
        "snr": field(value, 232, 8),
        "burst_seq": field(value, 240, 12),
        "integrity": field(value, 252, 4),
    }


def decode_avg(value):
    # The four integrity causes sit below the CFO
    cfo = field(value, 4, 24)
    if cfo >= 1 << 23:
        cfo -= 1 << 24
    return {
        "integrity": field(value, 0, 4),
        "cfo": cfo,
        "t4": field(value, 28, 48),
        "t3": field(value, 76, 48),
        "t2": field(value, 124, 48),
        "t1": field(value, 172, 48),
        "stamps_valid": field(value, 220, 1),
        "avg_slot": field(value, 221, 3),
        "session": field(value, 224, 8),
    }


def decode_counters(value):
    names = ["protocol", "join_unmatched", "no_burst", "out_of_order", "stale", "duplicate"]
    return {name: field(value, 16 * i, 16) for i, name in enumerate(names)}


class MatcherEnv:
    """Drives every port once per cycle at the falling edge and samples transfers."""

    def __init__(self, dut, seed=1, ready_prob=1.0, answer_delay=(2, 2), accept_delay=(1, 4)):
        self.dut = dut
        self.core = dut.u_dut
        self.rng = random.Random(seed)
        self.ready_prob = ready_prob
        self.answer_delay = answer_delay
        self.accept_delay = accept_delay
        self.cycle = 0
        self.opens = deque()
        self.txd_queue = []
        self.rx_queue = []
        self.frames = {}
        self.claims = {}
        self.answers = []
        self.answer_held = None
        self.answer_wait_cycles = 0
        self.pending_accept = deque()
        self.records = []
        self.accepts = []
        self.avgs = []
        self.outcomes = []
        self.credits = 0
        self.join_log = []
        self.abort_requests = deque()
        self.close_requests = deque()
        self.abort_done = 0
        self.close_done = 0
        self.running = False
        self.stall_cycles = 0
        self.cancel_withdraws = True
        self.hold_records = False
        self.hold_requests = False
        self.hold_accepts = False
        self.hold_answers = False
        self.open_not_before = 0
        self.credit_log = []
        # Unused records given with each credit return, and any shown without a return
        self.unused_log = []
        self.stray_unused = 0
        # Averaging unit stand-in: one floor answer per transfer, in order, a cycle or more later
        self.floor_rng = random.Random(seed + 7)
        self.floor_delay = (1, 6)
        self.floor_rule = lambda item: 0
        self.floor_queue = deque()
        self.floors = []
        self.hold_floor = False
        self.log = dut._log
        # Count the cycles in which a peer frame waits in the frame register for its lane
        try:
            self.stall_probe = self.core.frame_wait
        except AttributeError:
            self.stall_probe = None
            self.log.warning("no frame register probe in this design, lane waits are not counted")

    async def start(self, xchg_timeout=2000, report_timeout=4000):
        dut = self.dut
        Clock(dut.clk, 2, unit="ns").start()
        dut.xchg_timeout.value = xchg_timeout
        dut.report_timeout.value = report_timeout
        for name in ["txd_valid", "rx_valid", "open_valid", "close_valid", "abort_valid",
                     "join_rsp_valid", "rec_accepted", "out_ready", "rec_ready", "avg_ready",
                     "join_req_ready", "avg_floor_valid", "avg_floor_flag"]:
            getattr(dut, name).value = 0
        for name in ["txd_session", "txd_token", "txd_tag", "txd_kind", "txd_status",
                     "rx_session", "rx_token", "rx_tag", "rx_kind", "rx_fu_valid",
                     "rx_fu_token", "rx_fu_ta", "rx_fu_tb", "open_session", "open_gen",
                     "open_token", "open_role", "open_retry", "open_retries_left",
                     "open_burst_seq", "open_exchanges", "open_avg_slot", "close_session",
                     "abort_session", "join_rsp_slot", "join_rsp_tag", "join_rsp_status",
                     "join_rsp_stamp", "join_rsp_epoch", "join_rsp_cfo", "join_rsp_snr",
                     "join_rsp_los", "join_rsp_chain", "join_rsp_integrity"]:
            getattr(dut, name).value = 0
        await self.reset()
        if not self.running:
            self.running = True
            import cocotb
            cocotb.start_soon(self._run())

    async def reset(self, cycles=3):
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.claims.clear()
        self.answers.clear()
        self.pending_accept.clear()
        self.floor_queue.clear()

    async def wait_sweep(self):
        await RisingEdge(self.dut.clk)
        while int(self.dut.sweep_busy.value):
            await RisingEdge(self.dut.clk)
        self.log.info("session table sweep done at cycle %d", self.cycle)

    # Scenario helpers
    def open(self, session, token, role=0, retry=0, retries_left=0, gen=0, burst_seq=0,
             exchanges=0, avg_slot=0):
        self.opens.append(dict(session=session, token=token, role=role, retry=retry,
                               retries_left=retries_left, gen=gen, burst_seq=burst_seq,
                               exchanges=exchanges, avg_slot=avg_slot))

    def _due(self, session, token, delay):
        # The MAC answers only after it has taken the request
        for item in self.opens:
            if (item["session"], item["token"]) == (session, token):
                return ("gate", session, token, delay)
        return self.cycle + delay

    def txd(self, session, token, tag, kind=TXK_FRAME, status=TXS_ACKED, delay=0):
        self.txd_queue.append((self._due(session, token, delay), dict(session=session, token=token, tag=tag,
                                                         kind=kind, status=status)))

    def rx(self, session, token, tag, kind=RXK_RESPONSE, fu=None, delay=0):
        event = dict(session=session, token=token, tag=tag, kind=kind, fu_valid=0, fu_token=0,
                     fu_ta=0, fu_tb=0)
        if fu is not None:
            event.update(fu_valid=1, fu_token=fu[0], fu_ta=fu[1], fu_tb=fu[2])
        self.rx_queue.append((self._due(session, token, delay), event))

    def frame(self, tag, status, stamp, epoch=0, delay=0, cfo=0, snr=30, los=5, chain=1,
              integrity=0):
        self.frames[tag] = dict(status=status, stamp=stamp, epoch=epoch, ready=self.cycle + delay,
                                cfo=cfo, snr=snr, los=los, chain=chain, integrity=integrity)

    def abort(self, session):
        self.abort_requests.append(session)

    def close(self, session):
        self.close_requests.append(session)

    def close_pending(self, session):
        return session in self.close_requests

    def counters(self):
        return decode_counters(int(self.dut.counters.value))

    async def wait_for(self, condition, limit=20000, what="condition"):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"timed out waiting for {what}")

    async def idle(self, cycles):
        await ClockCycles(self.dut.clk, cycles)

    # Cycle loop
    def _pop_due(self, queue):
        for index, (due, event) in enumerate(queue):
            if not isinstance(due, tuple) and due <= self.cycle:
                return index, event
        return None, None

    async def _run(self):
        dut = self.dut
        pending = {}
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self._apply(pending)
            pending = self._drive()
            await ReadOnly()
            pending = self._sample(pending)

    def _drive(self):
        dut = self.dut
        rng = self.rng
        state = {}

        # Scheduler opens, one per cycle
        if self.opens and int(dut.rst_n.value) and self.cycle >= self.open_not_before:
            item = self.opens.popleft()
            dut.open_valid.value = 1
            for key, value in item.items():
                getattr(dut, "open_" + key).value = value
            self.log.debug("open %s at %d", item, self.cycle)
            for queue in (self.txd_queue, self.rx_queue):
                for index, (due, event) in enumerate(queue):
                    if isinstance(due, tuple) and due[1:3] == (item["session"], item["token"]):
                        queue[index] = (self.cycle + due[3], event)
        else:
            dut.open_valid.value = 0

        # MAC events in queue order
        index, event = self._pop_due(self.txd_queue)
        dut.txd_valid.value = int(event is not None)
        state["txd_index"] = index
        if event is not None:
            for key, value in event.items():
                getattr(dut, "txd_" + key).value = value
        index, event = self._pop_due(self.rx_queue)
        dut.rx_valid.value = int(event is not None)
        state["rx_index"] = index
        if event is not None:
            for key, value in event.items():
                getattr(dut, "rx_" + key).value = value

        # Host requests held until ready
        dut.abort_valid.value = int(bool(self.abort_requests))
        dut.abort_session.value = self.abort_requests[0] if self.abort_requests else 0
        dut.close_valid.value = int(bool(self.close_requests))
        dut.close_session.value = self.close_requests[0] if self.close_requests else 0

        # Frame-table answers whose time has come, each held until rsp_ready
        self.answers.sort(key=lambda item: item[0])
        if self.answer_held is None and self.answers and self.answers[0][0] <= self.cycle and \
                not self.hold_answers:
            self.answer_held = self.answers.pop(0)
        if self.answer_held is not None:
            _, slot, tag, info = self.answer_held
            state["presented"] = True
            dut.join_rsp_valid.value = 1
            dut.join_rsp_slot.value = slot
            dut.join_rsp_tag.value = tag
            dut.join_rsp_status.value = info["status"]
            dut.join_rsp_stamp.value = info["stamp"]
            dut.join_rsp_epoch.value = info["epoch"]
            dut.join_rsp_cfo.value = info["cfo"] & 0xFFFFFF
            dut.join_rsp_snr.value = info["snr"]
            dut.join_rsp_los.value = info["los"]
            dut.join_rsp_chain.value = info["chain"]
            dut.join_rsp_integrity.value = info.get("integrity", 0)
        else:
            dut.join_rsp_valid.value = 0

        # Host accepts records in order
        if self.pending_accept and self.pending_accept[0] <= self.cycle and not self.hold_accepts:
            self.pending_accept.popleft()
            self.accepts.append(self.cycle)
            dut.rec_accepted.value = 1
        else:
            dut.rec_accepted.value = 0

        # Floor answers in transfer order, one a cycle
        if self.floor_queue and not self.hold_floor and self.floor_queue[0][0] <= self.cycle:
            _, item, flag = self.floor_queue.popleft()
            dut.avg_floor_valid.value = 1
            dut.avg_floor_flag.value = flag
            self.floors.append(dict(item, flag=flag, floor_cycle=self.cycle))
        else:
            dut.avg_floor_valid.value = 0
            dut.avg_floor_flag.value = 0

        # Backpressure
        for name in ["out_ready", "rec_ready", "avg_ready", "join_req_ready"]:
            getattr(dut, name).value = int(rng.random() < self.ready_prob)
        if self.hold_records:
            dut.rec_ready.value = 0
        if self.hold_requests:
            dut.join_req_ready.value = 0
        return state

    def _sample(self, state):
        dut = self.dut
        done = dict(state)
        if not int(dut.rst_n.value):
            return {}
        done["txd"] = int(dut.txd_valid.value) and int(dut.txd_ready.value)
        done["rx"] = int(dut.rx_valid.value) and int(dut.rx_ready.value)
        if int(dut.out_valid.value) and int(dut.out_ready.value):
            # Read the stamps only with out_fu_valid, since they come from data words that an
            # outcome without them may never have written
            fu_valid = int(dut.out_fu_valid.value)
            stamps = [int(dut.out_fu_t1.value), int(dut.out_fu_t4.value)] if fu_valid else [0, 0]
            self.outcomes.append(dict(session=int(dut.out_session.value),
                                      gen=int(dut.out_gen.value),
                                      token=int(dut.out_token.value),
                                      kind=int(dut.out_kind.value),
                                      fu_valid=fu_valid, t1=stamps[0], t4=stamps[1],
                                      cycle=self.cycle))
        if int(dut.rec_valid.value) and int(dut.rec_ready.value):
            record = decode_record(int(dut.rec_data.value))
            record["cycle"] = self.cycle
            self.records.append(record)
            last = self.pending_accept[-1] if self.pending_accept else 0
            self.pending_accept.append(max(last + 1, self.cycle + self.rng.randint(*self.accept_delay)))
        if int(dut.avg_valid.value) and int(dut.avg_ready.value):
            item = decode_avg(int(dut.avg_data.value))
            item["cycle"] = self.cycle
            self.avgs.append(item)
            last = self.floor_queue[-1][0] if self.floor_queue else 0
            due = max(last + 1, self.cycle + self.floor_rng.randint(*self.floor_delay))
            self.floor_queue.append((due, item, int(self.floor_rule(item))))
        if int(dut.credit_valid.value):
            self.credits += int(dut.credit_count.value)
            self.credit_log.append((self.cycle, int(dut.credit_count.value)))
            self.unused_log.append(int(dut.credit_records.value))
        elif int(dut.credit_records.value):
            self.stray_unused += 1
        if int(dut.abort_valid.value) and int(dut.abort_ready.value):
            done["abort"] = True
        if int(dut.close_valid.value) and int(dut.close_ready.value):
            done["close"] = True
        if int(dut.join_req_valid.value) and int(dut.join_req_ready.value):
            done["join"] = (int(dut.join_req_op.value), int(dut.join_req_slot.value),
                            int(dut.join_req_tag.value))
        if state.get("presented"):
            if int(dut.join_rsp_ready.value):
                done["answer"] = True
            else:
                self.answer_wait_cycles += 1
        if self.stall_probe is not None and int(self.stall_probe.value):
            self.stall_cycles += 1
        return done

    def _apply(self, done):
        if done.get("answer") and self.answer_held is not None:
            _, slot, tag, info = self.answer_held
            self.answer_held = None
            self.claims.pop((slot, tag), None)
            self.join_log.append(("answer", self.cycle - 1, slot, tag, info["status"]))
        if done.get("txd"):
            self.txd_queue.pop(done["txd_index"])
        if done.get("rx"):
            self.rx_queue.pop(done["rx_index"])
        if done.get("abort"):
            self.abort_requests.popleft()
            self.abort_done += 1
        if done.get("close"):
            self.close_requests.popleft()
            self.close_done += 1
        if "join" in done:
            op, slot, tag = done["join"]
            self.join_log.append(("request", self.cycle, op, slot, tag))
            if op == JOIN_CANCEL:
                self.claims.pop((slot, tag), None)
                if self.cancel_withdraws:
                    self.answers = [a for a in self.answers if (a[1], a[2]) != (slot, tag)]
            else:
                info = self.frames.get(tag)
                want = MEAS_TX if op == JOIN_CLAIM_TX else None
                if info is None or (want == MEAS_TX) != (info["status"] == MEAS_TX):
                    info = dict(status=MEAS_NONE, stamp=0, epoch=0, cfo=0, snr=0, los=0,
                                chain=0, ready=0)
                else:
                    del self.frames[tag]
                delay = self.rng.randint(*self.answer_delay)
                due = max(self.cycle + delay, info["ready"])
                self.claims[(slot, tag)] = due
                self.answers.append((due, slot, tag, info))


SLOT_FIELDS = [("busy", 1), ("opening", 1), ("primary", 1), ("member", 1), ("partner", 4),
               ("burst", 3), ("xstate", 3), ("request", 1), ("status", 4), ("session", 8),
               ("gen", 4), ("role", 1), ("token", 8), ("retries_left", 4), ("retries", 4),
               ("burst_seq", 16), ("txd_seen", 1), ("rx_seen", 1), ("report_seen", 1),
               ("local_done", 1), ("tx_state", 2), ("tx_tag", 8), ("tx_joined", 1), ("tx_ok", 1),
               ("rx_state", 2), ("rx_tag", 8), ("rx_joined", 1), ("rx_ok", 1), ("expired", 1),
               ("epoch", 4), ("step", 1), ("rec_pend", 1), ("acc_pend", 1), ("avg_pend", 1),
               ("out_pend", 1), ("finish", 1)]
SLOT_W = sum(width for _, width in SLOT_FIELDS)
SHOWN = ["busy", "primary", "member", "partner", "burst", "xstate", "session", "token",
         "tx_state", "rx_state", "tx_joined", "rx_joined", "report_seen", "rec_pend", "acc_pend",
         "avg_pend", "out_pend", "finish", "expired"]


def dump_slots(dut):
    """Decode the matcher's slot flops for a failure report."""
    try:
        value = int(dut.u_dut.slot_q.value)
    except AttributeError:
        return ["slot flops not found in this design"]
    lines = []
    for index in range(16):
        word = (value >> (index * SLOT_W)) & ((1 << SLOT_W) - 1)
        position = SLOT_W
        fields = {}
        for name, width in SLOT_FIELDS:
            position -= width
            fields[name] = (word >> position) & ((1 << width) - 1)
        if fields["busy"]:
            lines.append(f"slot {index}: " + " ".join(f"{k}={fields[k]}" for k in SHOWN))
    return lines
