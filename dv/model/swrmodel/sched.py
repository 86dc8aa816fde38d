"""Session sequencing: tokens, retries, bursts and follow-up stamps"""

from dataclasses import dataclass

from .exchange import next_token
from .timebase import TS_MOD

# A session keeps t4 as its difference from t1 in 32 bits
FU_DIFF_LIMIT = 1 << 32


def kept_follow_up(fu):
    """Follow-up stamps a session keeps from (token, t1, t4), None when none

    Stamps whose turnaround (t4 - t1) mod 2^48 is 2^32 ps or more are not
    kept, so the next request carries no follow-up.
    """
    if fu is None:
        return None
    token, t1, t4 = fu
    difference = (int(t4) - int(t1)) % TS_MOD
    if difference >= FU_DIFF_LIMIT:
        return None
    return token, int(t1), (int(t1) + difference) % TS_MOD


@dataclass
class Request:
    session: int
    token: int
    role: int
    format: int
    fu_valid: int = 0
    fu_token: int = 0
    fu_t1: int = 0
    fu_t4: int = 0
    retry: bool = False
    retries_left: int = 0
    burst_seq: int = 0


class SessionModel:
    """What a responder session asks for next, in order (not in time)

    Tokens are 8-bit counters that skip 0 and survive abort, delete and
    start; only the reset sweep clears them.
    """

    def __init__(self, session, exchanges=1, retry_limit=0, num_bursts=1, role=0, format=0):
        self.session = session
        self.exchanges = exchanges
        self.retry_limit = retry_limit
        self.num_bursts = num_bursts
        self.role = role
        self.format = format
        self.token = 0
        self.running = False
        self.follow_up = None
        self.retry = False
        self.retries_left = retry_limit
        self.count = 0
        self.burst_seq = 0

    def start(self):
        self.running = True
        self.burst_seq = 0
        self.count = 0
        self.retry = False
        self.retries_left = self.retry_limit

    def abort(self):
        self.running = False
        self.follow_up = None

    def request(self):
        """The next request, as the MAC takes it"""
        assert self.running
        if self.count == 0 and not self.retry:
            self.burst_seq += 1
        self.token = next_token(self.token)
        fu = self.follow_up if self.role == 0 else None
        if not self.retry:
            retries_left = self.retry_limit
        else:
            retries_left = self.retries_left - 1
        self.retries_left = retries_left
        request = Request(self.session, self.token, self.role, self.format,
                          fu_valid=int(fu is not None), retry=self.retry,
                          retries_left=retries_left, burst_seq=self.burst_seq)
        if fu is not None:
            request.fu_token, request.fu_t1, request.fu_t4 = fu
        return request

    def outcome_retry(self):
        self.retry = True

    def outcome_next(self, fu=None):
        """An exchange ended; fu is (token, t1, t4) of a complete one"""
        self.follow_up = kept_follow_up(fu)
        self.retry = False
        self.count += 1
        if self.count >= self.exchanges:
            self.count = 0
            if self.num_bursts and self.burst_seq >= self.num_bursts:
                self.running = False
