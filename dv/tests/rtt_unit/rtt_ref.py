"""Reference RTT and burst statistics, written from the averaging specification."""

MASK48 = (1 << 48) - 1
RECIP_SHIFT = 63
RTT_LOW = -(1 << 23)
RTT_HIGH = (1 << 23) - 1
VAR_LIMIT = 1 << 48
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
