"""Initiator burst: peer frames, follow-ups, lanes and the records they give"""

from dataclasses import dataclass

from . import exchange as ex
from . import integrity as integ

LANES = 2
KEPT_ACKS = 2


def newer(token, than):
    """Token is newer than another on the raw 8-bit values"""
    return 1 <= (int(token) - int(than)) % 256 <= 127


@dataclass
class Exchange:
    token: int
    lane: int
    rx: ex.Stamp = None  # answer of the peer frame's claim (t2)
    tx: ex.Stamp = None  # answer of our acknowledgment's claim (t3)
    acked: bool = False  # TX-done of kind 1 with status 3 seen
    follow_up: tuple = None  # (t1, t4) from the peer
    state: str = "wait"  # wait, report or end
    status: str = None
    local: bool = False  # OUT_NEXT given
    record: dict = None


class InitiatorBurst:
    """One live initiator burst of a session, in event order (not in time)

    Holds the two lanes (0 is the primary, 1 the secondary), the open
    exchanges oldest first, the kept acknowledgments and the peer frame
    that waits for a lane. Records are appended to ``records`` when their
    exchange ends, and ``deliver`` stands for the record and averaging
    transfer leaving, which frees the lane.
    """

    def __init__(self, session, exchanges, burst_seq=0, last=0):
        self.session = session
        self.limit = exchanges
        self.burst_seq = burst_seq
        self.last = last
        self.live = True
        self.closed = False
        self.close_waits = False
        self.count = 0
        self.newest = None
        self.lanes = [None] * LANES
        self.open = []
        self.kept = []
        self.waiting = None
        self.records = []
        self.outcomes = []
        self.counters = dict(duplicate=0, stale=0, out_of_order=0, no_burst=0)
        self.burst_end = False

    # Events from the MAC
    def frame(self, token, follow_up=None):
        """RX event of kind 1, follow_up as (fu_token, t1, t4) or None

        Returns "opened", "waits", "no_burst" or "duplicate".
        """
        assert self.waiting is None, "RX event taken while a frame waits for its lane"
        if follow_up is not None:
            self._follow_up(follow_up)
        if not self.live or self.closed or self.count >= self.limit:
            self.counters["no_burst"] += 1
            return "no_burst"
        if token == self.newest or any(x.token == token for x in self.open):
            self.counters["duplicate"] += 1
            return "duplicate"

        # The older of two open exchanges ends only while it has no follow-up
        if len(self.open) == LANES and self.open[0].follow_up is None:
            self._end(self.open[0], "XST_NO_REPORT")
        self.waiting = token
        self._take_lane()
        return "waits" if self.waiting is not None else "opened"

    def report(self, follow_up):
        """RX event of kind 2, with the follow-up of the newest exchange"""
        assert self.waiting is None, "RX event taken while a frame waits for its lane"
        self._follow_up(follow_up)

    def ack(self, token, status=3):
        """TX-done of kind 1 for our acknowledgment of a peer frame"""
        match = self._find(token, "wait")
        if match is not None and not match.acked:
            if status != 3:
                self._end(match, "XST_FAILED")
            else:
                match.acked = True
            return
        if status == 3 and self.live and not self.closed and (
                self.newest is None or newer(token, self.newest)):
            # an acknowledgment that overtook its frame waits in the burst
            self.kept.append(token)
            del self.kept[:-KEPT_ACKS]
            return
        self._discard(token)

    # Answers of the frame table
    def answer_rx(self, token, stamp):
        match = self._find(token, "wait")
        assert match is not None and match.rx is None, f"RX answer of token {token} not claimed"
        match.rx = stamp
        self._joined(match)

    def answer_tx(self, token, stamp):
        match = self._find(token, "wait")
        assert match is not None and match.acked and match.tx is None, \
            f"TX answer of token {token} not claimed"
        match.tx = stamp
        self._joined(match)

    # Timeouts, the scheduler and delivery
    def timeout(self, token):
        """The timeout of the exchange's state ran out"""
        match = self._find(token)
        assert match is not None, f"timeout of token {token} with no open exchange"
        self._end(match, "XST_TIMEOUT" if match.state == "wait" else "XST_NO_REPORT")

    def close(self):
        """The scheduler's close, which waits while a frame waits for its lane"""
        if self.waiting is not None:
            self.close_waits = True
            return False
        self.closed = True
        self._check_end()
        return True

    def deliver(self, token, floor_flag=False):
        """The ended exchange's averaging transfer and record have left"""
        lane = next((k for k, x in enumerate(self.lanes)
                     if x is not None and x.token == token and x.state == "end"), None)
        assert lane is not None, f"delivery of token {token} that has not ended"
        record = self.lanes[lane].record
        if floor_flag:
            record["integrity"] |= integ.RTT_FLOOR
        self.lanes[lane] = None
        self._take_lane()
        if self.close_waits and self.waiting is None:
            self.close_waits = False
            self.close()
        self._check_end()

    def free_lane(self):
        """Lane a frame would take now, None when none qualifies"""
        for lane, held in enumerate(self.lanes):
            if held is None:
                return lane
        return None

    # Rules behind the events
    def _find(self, token, state=None):
        for x in self.open:
            if x.token == token and (state is None or x.state == state):
                return x
        return None

    def _discard(self, token):
        self.counters[ex.classify(token, self.last)] += 1

    def _follow_up(self, follow_up):
        token, t1, t4 = follow_up
        match = self._find(token)
        if match is None or match.follow_up is not None:
            self._discard(token)
            return
        match.follow_up = (t1, t4)
        if match.state == "report":
            self._end(match, "XST_COMPLETE")

    def _take_lane(self):
        lane = self.free_lane()
        if self.waiting is None or lane is None:
            return
        token = self.waiting
        self.waiting = None
        opened = Exchange(token, lane)
        if token in self.kept:
            opened.acked = True
        self.kept = [kept for kept in self.kept if newer(kept, token)]
        self.lanes[lane] = opened
        self.open.append(opened)
        self.count += 1
        self.newest = token

    def _joined(self, match):
        if match.rx is None or match.tx is None:
            return
        status = ex.join_status(match.tx.status, match.rx.status, match.tx.epoch,
                                match.rx.epoch)
        if status != "XST_COMPLETE":
            self._end(match, status)
        elif match.follow_up is not None:
            self._end(match, status)
        else:
            match.state = "report"
            match.local = True
            self.outcomes.append(match.token)

    def _end(self, match, status):
        assert not (status == "XST_NO_REPORT" and match.follow_up is not None), \
            f"token {match.token} with its follow-up ended NO_REPORT"
        match.state = "end"
        match.status = status
        if not match.local:
            match.local = True
            self.outcomes.append(match.token)
        self.open.remove(match)
        self.last = match.token
        match.record = ex.initiator_end_record(self.session, match.token, status, match.rx,
                                               match.tx, match.follow_up, self.burst_seq)
        self.records.append(match.record)

    def _check_end(self):
        if self.closed and not self.open and self.waiting is None and \
                all(held is None for held in self.lanes):
            self.burst_end = True
