"""Time base: picosecond counter, ToD and ToA assembly, frame table"""

from dataclasses import dataclass, field

from .fixed import mask, shift_round, signed, wrap
from .pkg import P

TS_W = P["TS_W"]
TS_MOD = 1 << TS_W
FRAC_W = P["TS_FRAC_W"]
FP_FRAC_W = P["FP_FRAC_W"]
EPOCH_W = P["EPOCH_W"]
SAMPLE_PERIOD_PS = (50000, 25000, 12500, 6250)


def ts_add(*values):
    return sum(int(v) for v in values) % TS_MOD


def ts_diff(later, earlier):
    """later - earlier modulo 2^48, read as a signed difference"""
    return signed(int(later) - int(earlier), TS_W)


def increment_for_clock(clock_hz):
    """Integer and 2^-32 fraction of the per-cycle increment in ps"""
    total = round((1e12 / clock_hz) * (1 << FRAC_W))
    return total >> FRAC_W, total & mask(FRAC_W)


class Counter:
    """Cycle model of the 48-bit counter with its 32-bit fraction"""

    def __init__(self, incr_int=0, incr_frac=0, rate_trim=0):
        self.acc = 0
        self.epoch = 0
        self.incr_int = incr_int
        self.incr_frac = incr_frac
        self.rate_trim = rate_trim

    @property
    def value(self):
        return self.acc >> FRAC_W

    @property
    def step(self):
        return (self.incr_int << FRAC_W) + self.incr_frac + self.rate_trim

    def tick(self, cycles=1):
        self.acc = (self.acc + cycles * self.step) & mask(TS_W + FRAC_W)

    def load(self, value):
        self.acc = (int(value) % TS_MOD) << FRAC_W
        self.epoch = (self.epoch + 1) & mask(EPOCH_W)

    def trim_phase(self, picoseconds):
        self.acc = (self.acc + (int(picoseconds) << FRAC_W)) & mask(TS_W + FRAC_W)
        self.epoch = (self.epoch + 1) & mask(EPOCH_W)

    def at(self, cycles):
        """Counter value after a number of cycles, without advancing"""
        return ((self.acc + cycles * self.step) & mask(TS_W + FRAC_W)) >> FRAC_W


def tod(t_event, phase_ps, tx_cal_ps):
    """Departure time of a TX start event"""
    return ts_add(t_event, phase_ps, tx_cal_ps)


def fp_offset_ps(fp_pos, ts_ps):
    """First-path position (signed, FP_FRAC_W fraction bits) times Ts, rounded"""
    return shift_round(int(fp_pos) * int(ts_ps), FP_FRAC_W)


def toa(t_event, phase_ps, coarse, fp_pos, bw, rx_cal_ps):
    """Arrival time: t_event + phase + (coarse + t) x Ts - rx_cal, modulo 2^48

    fp_pos is the first-path position in samples with FP_FRAC_W fraction
    bits. The coarse part is exact; the fraction is rounded half up to 1 ps.
    """
    ts_ps = SAMPLE_PERIOD_PS[bw]
    position = (int(coarse) << FP_FRAC_W) + int(fp_pos)
    return ts_add(t_event, phase_ps, fp_offset_ps(position, ts_ps), -int(rx_cal_ps))


def position_from_delay(delay_samples):
    """Nearest FP_FRAC_W fixed-point position to a delay in samples"""
    return int(round(delay_samples * (1 << FP_FRAC_W)))


@dataclass
class FrameEntry:
    tag: int
    kind: int  # 0 RX, 1 TX
    stamp: int  # event time plus phase
    epoch: int
    bw: int = 0
    tone_map: int = 0
    chain_field: int = 0
    coarse: int = 0
    toff: int = 0
    cfo_hz: int = 0
    status: str = "MEAS_PENDING"
    result: dict = field(default_factory=dict)
    claimed: bool = False


class FrameTable:
    """Sixteen entries, indexed by the low tag bits and checked on the full tag"""

    def __init__(self, entries=None):
        self.entries = [None] * (entries or P["FTAB_ENTRIES"])

    def index(self, tag):
        return int(tag) % len(self.entries)

    def event(self, kind, tag, stamp, epoch, **fields):
        entry = FrameEntry(tag=tag, kind=kind, stamp=stamp, epoch=epoch, **fields)
        if kind == 1:
            entry.status = "MEAS_TX"
        self.entries[self.index(tag)] = entry
        return entry

    def lookup(self, tag):
        entry = self.entries[self.index(tag)]
        if entry is not None and entry.tag == tag:
            return entry
        return None

    def cfo(self, tag, cfo_hz):
        entry = self.lookup(tag)
        if entry is not None:
            entry.cfo_hz = int(cfo_hz)

    def release(self, tag):
        entry = self.lookup(tag)
        if entry is not None:
            self.entries[self.index(tag)] = None
