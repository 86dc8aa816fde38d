"""Round-trip time with the clock ratio, and burst averaging"""

from dataclasses import dataclass

from .fixed import shift_round, signed
from .pkg import P

TS_W = P["TS_W"]

# Scale of the host's reciprocal carrier frequency: 1/fc = recip x 2^-RECIP_SHIFT
RECIP_SHIFT = 64
TRIM_FRAC_W = 8


def carrier_recip(carrier_hz, shift=RECIP_SHIFT):
    return int(round((1 << shift) / carrier_hz))


def diff48(later, earlier):
    return signed(int(later) - int(earlier), TS_W)


def rtt_ps(t1, t2, t3, t4, cfo_hz, recip, shift=RECIP_SHIFT):
    """RTT = (t4 - t1) - (t3 - t2) x (1 + CFO x recip), in ps

    Differences are taken modulo 2^48. The correction term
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
    mean: int = 0
    minimum: int = 0
    variance: int = 0


def average(values, trim_frac, mean_round=shift_round):
    """Sort, trim floor(n x trim_frac / 256) per end, then mean, min, variance

    Mean is sum / used truncated toward minus infinity; variance is the
    population variance (sum of squares / used - mean^2) from integer sums.
    """
    stored = sorted(int(v) for v in values)
    count = len(stored)
    trim = (count * int(trim_frac)) >> TRIM_FRAC_W
    used = stored[trim:count - trim]
    if len(used) < 2:
        return Summary(False, count, len(used))
    total = sum(used)
    squares = sum(v * v for v in used)
    mean = total // len(used)
    variance = (squares * len(used) - total * total) // (len(used) * len(used))
    return Summary(True, count, len(used), mean, used[0], variance)
