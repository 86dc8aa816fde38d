"""Exchanges: tokens, classification, status and records"""

from dataclasses import dataclass, field

from . import integrity as integ
from .pkg import SWR, struct
from .rtt import rtt_ps

XST = SWR.enums["xchg_status_e"]
REC = SWR.enums["rec_type_e"]
MEAS = SWR.enums["meas_status_e"]
OUT = SWR.enums["outcome_e"]
XCHG_REC = struct("xchg_rec_t")
SUMMARY_REC = struct("summary_rec_t")
BURST_SEQ_MASK = (1 << XCHG_REC.fields["burst_seq"].width) - 1


def next_token(token):
    """Per-session 8-bit token counter that skips 0"""
    token = (int(token) + 1) & 0xFF
    return token or 1


def classify(token, last):
    """Class of an event token that matches no open exchange"""
    token &= 0xFF
    last &= 0xFF
    if token == last:
        return "duplicate"
    if 1 <= (last - token) % 256 <= 127:
        return "stale"
    return "out_of_order"


def join_status(tx_status, rx_status, tx_epoch, rx_epoch):
    """Exchange status once both joins have answered (names of meas_status_e)"""
    if tx_status != "MEAS_TX" or rx_status != "MEAS_DONE":
        return "XST_INVALID"
    if tx_epoch != rx_epoch:
        return "XST_TB_STEP"
    return "XST_COMPLETE"


@dataclass
class Stamp:
    """What the frame table answers for one tag"""

    status: str  # meas_status_e name
    stamp: int = 0
    epoch: int = 0
    cfo_hz: int = 0
    snr: int = 0
    los_ratio: int = 0
    chain: int = 0
    integrity: int = 0  # causes 1 to 3, carried only with MEAS_DONE

    @property
    def causes(self):
        return self.integrity if self.valid_rx else 0

    @property
    def valid_tx(self):
        return self.status == "MEAS_TX"

    @property
    def valid_rx(self):
        return self.status == "MEAS_DONE"


@dataclass
class Record:
    """Decoded exchange record"""

    rtype: int
    status: int
    session: int
    token: int
    role: int
    toa_valid: int
    toa_chain: int
    retries: int
    t1: int
    t2: int
    t3: int
    t4: int
    snr: int
    los_ratio: int
    burst_seq: int
    integrity: int = 0
    word: int = field(default=0, repr=False)

    @property
    def status_name(self):
        return {v: k for k, v in XST.items()}.get(self.status, str(self.status))

    def rtt(self, cfo_hz=0, recip=0):
        return rtt_ps(self.t1, self.t2, self.t3, self.t4, cfo_hz, recip)


def decode(word):
    """Record from its 256-bit word; summaries keep their own fields"""
    rtype = word & 0xF
    if rtype == REC["REC_SUMMARY"]:
        fields = SUMMARY_REC.unpack(word)
        fields["word"] = word
        return fields
    fields = XCHG_REC.unpack(word)
    return Record(word=word, **fields)


def responder_record(session, token, tx, rx, retries=0, burst_seq=0, status=None):
    """Expected record of a responder exchange whose joins both answered

    Stamps are zero unless their answer carried one; the quality fields
    come from the RX answer whatever its status.
    """
    if status is None:
        status = join_status(tx.status, rx.status, tx.epoch, rx.epoch)
    return dict(
        rtype=REC["REC_EXCHANGE"], status=XST[status], session=session, token=token, role=0,
        t1=tx.stamp if tx.valid_tx else 0, t2=0, t3=0, t4=rx.stamp if rx.valid_rx else 0,
        toa_valid=int(rx.valid_rx), toa_chain=rx.chain, snr=rx.snr, los_ratio=rx.los_ratio,
        retries=retries, burst_seq=burst_seq & BURST_SEQ_MASK, integrity=rx.causes)


def failed_record(session, token, role=0, retries=0, burst_seq=0, status="XST_FAILED"):
    """Record of an exchange that ended before its joins"""
    return dict(rtype=REC["REC_EXCHANGE"], status=XST[status], session=session, token=token,
                role=role, t1=0, t2=0, t3=0, t4=0, toa_valid=0, toa_chain=0, snr=0,
                los_ratio=0, retries=retries, burst_seq=burst_seq & BURST_SEQ_MASK,
                integrity=0)


def timeout_record(session, token, tx=None, retries=0, burst_seq=0):
    """Record of a responder exchange that timed out before its RX answer

    The TX answer's stamp is kept when it arrived with MEAS_TX; t4, the ToA
    and the quality fields stay 0 without an RX answer.
    """
    fields = failed_record(session, token, retries=retries, burst_seq=burst_seq,
                           status="XST_TIMEOUT")
    if tx is not None and tx.valid_tx:
        fields["t1"] = tx.stamp
    return fields


def initiator_end_record(session, token, status, rx=None, tx=None, follow_up=None,
                         burst_seq=0, floor_flag=False):
    """Record of an initiator exchange that ended with any status

    rx and tx are the join answers that arrived (None for one that did not),
    so a stamp and the quality fields stay 0 without their answer.
    """
    t1, t4 = follow_up if follow_up is not None else (0, 0)
    valid_rx = rx is not None and rx.valid_rx
    return dict(
        rtype=REC["REC_EXCHANGE"], status=XST[status], session=session, token=token, role=1,
        t1=t1, t2=rx.stamp if valid_rx else 0,
        t3=tx.stamp if tx is not None and tx.valid_tx else 0, t4=t4,
        toa_valid=int(valid_rx), toa_chain=rx.chain if rx is not None else 0,
        snr=rx.snr if rx is not None else 0, los_ratio=rx.los_ratio if rx is not None else 0,
        retries=0, burst_seq=burst_seq & BURST_SEQ_MASK,
        integrity=(rx.causes if rx is not None else 0) | (integ.RTT_FLOOR if floor_flag else 0))


def initiator_record(session, token, rx, tx, follow_up=None, burst_seq=0, status=None,
                     floor_flag=False):
    """Expected record of an initiator exchange

    rx is the answer for the peer frame (t2), tx the answer for our
    acknowledgment (t3), follow_up the peer's (t1, t4) or None, floor_flag
    the averaging unit's answer for it.
    """
    if status is None:
        status = join_status(tx.status, rx.status, tx.epoch, rx.epoch)
        if status == "XST_COMPLETE" and follow_up is None:
            status = "XST_NO_REPORT"
    t1, t4 = follow_up if follow_up is not None else (0, 0)
    return dict(
        rtype=REC["REC_EXCHANGE"], status=XST[status], session=session, token=token, role=1,
        t1=t1, t2=rx.stamp if rx.valid_rx else 0, t3=tx.stamp if tx.valid_tx else 0, t4=t4,
        toa_valid=int(rx.valid_rx), toa_chain=rx.chain, snr=rx.snr, los_ratio=rx.los_ratio,
        retries=0, burst_seq=burst_seq & BURST_SEQ_MASK,
        integrity=rx.causes | (integ.RTT_FLOOR if floor_flag else 0))


class Scoreboard:
    """Expected exchange records keyed by session and token

    Checks that every record is expected exactly once (nothing duplicated or
    credited to the wrong session) and, at the end, that none is missing.
    """

    def __init__(self, log=None):
        self.expected = {}
        self.seen = {}
        self.errors = []
        self.matched = 0
        self.log = log

    def expect(self, fields, compare=None):
        key = (fields["session"], fields["token"], fields["role"])
        self.expected.setdefault(key, []).append((fields, compare))

    def _error(self, text):
        self.errors.append(text)
        if self.log:
            self.log(text)

    def observe(self, word):
        record = decode(word)
        if isinstance(record, dict):
            return record
        key = (record.session, record.token, record.role)
        pending = self.expected.get(key)
        if not pending:
            self._error(f"unexpected record {record}")
            return record
        fields, compare = pending.pop(0)
        if not pending:
            del self.expected[key]
        names = compare or fields.keys()
        for name in names:
            if getattr(record, name) != fields[name]:
                self._error(f"session {record.session} token {record.token}: {name} "
                            f"expected {fields[name]:#x}, seen {getattr(record, name):#x}")
        self.matched += 1
        return record

    def missing(self):
        return [fields for entries in self.expected.values() for fields, _ in entries]

    def check(self):
        missing = self.missing()
        assert not self.errors, f"{len(self.errors)} record errors, first: {self.errors[0]}"
        assert not missing, f"{len(missing)} records missing, first: {missing[0]}"
