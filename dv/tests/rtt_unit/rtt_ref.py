"""Reference RTT and burst statistics, written from the averaging specification."""

MASK48 = (1 << 48) - 1
RECIP_SHIFT = 63
RTT_LOW = -(1 << 23)
RTT_HIGH = (1 << 23) - 1
VAR_LIMIT = 1 << 48
COUNT_LIMIT = 63
DEPTH = 32
FLOOR_CAUSE = 8
SST_VALID, SST_INVALID, SST_ABORTED = 0, 1, 2


def signed48(value):
    value &= MASK48
    return value - (1 << 48) if value >> 47 else value


def recip_for(carrier_hz):
    return int(round((1 << RECIP_SHIFT) / carrier_hz))


def rtt(t1, t2, t3, t4, cfo_hz, recip):
    """Exact RTT in ps; None when outside the stored range"""
    peer = signed48(t4 - t1)
    local = signed48(t3 - t2)
    ratio = cfo_hz * recip
    correction = (local * ratio + (1 << (RECIP_SHIFT - 1))) >> RECIP_SHIFT
    value = peer - local - correction
    return value


def stored(value):
    return RTT_LOW <= value <= RTT_HIGH


def signed32(value):
    value &= (1 << 32) - 1
    return value - (1 << 32) if value >> 31 else value


def below_floor(value, floor_en, floor):
    """Cause 4: the whole signed RTT under the sign-extended 32-bit floor"""
    return bool(floor_en) and value < signed32(floor)


class BurstTally:
    """Counts and causes of one burst as its exchanges arrive"""

    def __init__(self, recip, floor_en=0, floor=0):
        self.recip = recip
        self.floor_en = floor_en
        self.floor = floor
        self.values = []
        self.exchanges = 0
        self.dropped = 0
        self.flagged = 0
        self.causes = 0

    def add(self, t, cfo, stamps_valid=1, integrity=0, live=True):
        """Take one exchange; returns its floor flag"""
        self.exchanges = min(COUNT_LIMIT, self.exchanges + 1)
        self.causes |= integrity & 7
        flag = False
        value = None
        if stamps_valid:
            value = rtt(*t, cfo, self.recip)
            flag = below_floor(value, self.floor_en, self.floor)
        if flag:
            self.flagged = min(COUNT_LIMIT, self.flagged + 1)
        if live and value is not None and not flag and stored(value) and len(self.values) < DEPTH:
            self.values.append(value)
        else:
            self.dropped = min(COUNT_LIMIT, self.dropped + 1)
        return flag

    def integrity(self):
        return self.causes | (FLOOR_CAUSE if self.flagged else 0)


def summary(values, trim_frac):
    """Expected statistics of the stored values of one burst"""
    ordered = sorted(values)
    count = len(ordered)
    trim = (count * trim_frac) >> 8
    used = count - 2 * trim
    if used < 2:
        return dict(status=SST_INVALID, n_stored=count, n_used=max(used, 0), rtt_mean=0,
                    rtt_min=0, variance=0)
    kept = ordered[trim:count - trim]
    total = sum(kept)
    magnitude = (abs(total) * 256 + used // 2) // used
    mean = -magnitude if total < 0 else magnitude
    spread = used * sum(v * v for v in kept) - total * total
    variance = spread // (used * used) if spread < VAR_LIMIT else VAR_LIMIT - 1
    return dict(status=SST_VALID, n_stored=count, n_used=used, rtt_mean=mean, rtt_min=kept[0],
                variance=variance)
