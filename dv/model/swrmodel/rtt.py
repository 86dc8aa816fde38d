"""Round-trip time with the clock ratio, and burst averaging"""

from dataclasses import dataclass

from . import integrity as integ
from .fixed import shift_round, signed
from .pkg import P

TS_W = P["TS_W"]

# Scale of the host's reciprocal carrier frequency: 1/fc = recip x 2^-RECIP_SHIFT
RECIP_SHIFT = 63
TRIM_FRAC_W = 8
RTT_MIN = -(1 << 23)
RTT_MAX = (1 << 23) - 1
VARIANCE_MAX = (1 << 48) - 1
COUNT_MAX = 63


def carrier_recip(carrier_hz, shift=RECIP_SHIFT):
    return int(round((1 << shift) / carrier_hz))


def diff48(later, earlier):
    return signed(int(later) - int(earlier), TS_W)


def rtt_ps(t1, t2, t3, t4, cfo_hz, recip, shift=RECIP_SHIFT):
    """RTT = (t4 - t1) - (t3 - t2) x (1 + CFO x recip), in ps

    Differences are taken modulo 2^48 and read as signed. The correction
    (t3 - t2) x CFO x recip is rounded half up at 2^-shift.
    """
    peer = diff48(t4, t1)
    local = diff48(t3, t2)
    correction = shift_round(local * int(cfo_hz) * int(recip), shift)
    return peer - local - correction


def responder_delta(t1, t4):
    """t4 - t1 of a responder exchange"""
    return diff48(t4, t1)


@dataclass
class Summary:
    valid: bool
    n_stored: int
    n_used: int
    mean: int = 0  # 1/256 ps
    minimum: int = 0
    variance: int = 0


def average(values, trim_frac):
    """Sort, trim floor(n x trim_frac / 256) per end, then mean, minimum, variance

    The mean is S / m in 1/256 ps rounded half away from zero, the variance
    the population variance rounded down and saturated at 2^48 - 1.
    """
    stored = sorted(int(v) for v in values)
    count = len(stored)
    trim = (count * int(trim_frac)) >> TRIM_FRAC_W
    used = stored[trim:count - trim]
    m = len(used)
    if m < 2:
        return Summary(False, count, max(m, 0))
    total = sum(used)
    squares = sum(v * v for v in used)
    magnitude = (abs(total) * 256 + m // 2) // m
    mean = -magnitude if total < 0 else magnitude
    spread = m * squares - total * total
    variance = spread // (m * m) if spread < (1 << 48) else VARIANCE_MAX
    return Summary(True, count, m, mean, used[0], variance)


def floor_answer(t1, t2, t3, t4, cfo_hz, recip, stamps_valid, floor_en, floor):
    """floor_flag of the averaging unit's answer to one transfer"""
    if not stamps_valid:
        return False
    return integ.floor_flag(rtt_ps(t1, t2, t3, t4, cfo_hz, recip), floor, floor_en)


class Burst:
    """One averaging slot: exchanges in, summary fields out

    The RTT floor (check 4) is off unless floor_en is given, so a burst
    without it keeps its old summary.
    """

    def __init__(self, session, burst_seq, trim_frac=0x20, recip=0, floor_en=False, floor=0):
        self.session = session
        self.burst_seq = burst_seq
        self.trim_frac = trim_frac
        self.recip = recip
        self.floor_en = floor_en
        self.floor = floor
        self.values = []
        self.exchanges = 0
        self.dropped = 0
        self.flagged = 0
        self.causes = 0
        self.last_flag = False

    def exchange(self, t1, t2, t3, t4, cfo_hz, stamps_valid=True, integrity=0):
        """Take one transfer; returns the stored RTT or None

        integrity holds causes 1 to 3 of the transfer. The floor flag of the
        answer is left in last_flag.
        """
        self.exchanges = min(COUNT_MAX, self.exchanges + 1)
        self.causes |= int(integrity) & integ.DETECTOR_CAUSES
        self.last_flag = False
        if not stamps_valid:
            self.dropped = min(COUNT_MAX, self.dropped + 1)
            return None
        value = rtt_ps(t1, t2, t3, t4, cfo_hz, self.recip)
        if integ.floor_flag(value, self.floor, self.floor_en):
            self.last_flag = True
            self.causes |= integ.RTT_FLOOR
            self.flagged = min(COUNT_MAX, self.flagged + 1)
            self.dropped = min(COUNT_MAX, self.dropped + 1)
            return None
        if not RTT_MIN <= value <= RTT_MAX or len(self.values) >= 32:
            self.dropped = min(COUNT_MAX, self.dropped + 1)
            return None
        self.values.append(value)
        return value

    def summary(self, aborted=False):
        """Fields of summary_rec_t"""
        fields = dict(rtype=2, session=self.session, n_exchanges=self.exchanges,
                      n_dropped=self.dropped, n_stored=len(self.values),
                      burst_seq=self.burst_seq, rtt_mean=0, rtt_min=0, variance=0,
                      n_flagged=self.flagged, integrity=self.causes, reserved=0)
        if aborted:
            fields.update(status=2, n_used=0)
            return fields
        result = average(self.values, self.trim_frac)
        fields.update(status=0 if result.valid else 1, n_used=result.n_used)
        if result.valid:
            fields.update(rtt_mean=result.mean, rtt_min=result.minimum,
                          variance=result.variance)
        return fields
