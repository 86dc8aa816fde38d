"""Time base: picosecond counter, ToD and ToA assembly, frame table"""

from dataclasses import dataclass, field

from .fixed import mask, signed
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
    """Register model of the counter, one call of edge() per rising edge

    Inputs are the configuration values seen in the cycle that the edge
    ends. Register names follow the time base section.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        self.step_reg = 0
        self.trim1 = (0, 0)
        self.load1 = (0, 0)
        self.addend = 0
        self.trim2 = 0
        self.load2 = (0, 0)
        self.fraction = 0
        self.carry = 0
        self.time = 0
        self.epoch = 0

    def edge(self, incr_int, incr_frac, rate_trim=0, trim=(0, 0), load=(0, 0)):
        step, trim1, load1 = self.step_reg, self.trim1, self.load1
        addend, trim2, load2 = self.addend, self.trim2, self.load2
        fraction, carry, time = self.fraction, self.carry, self.time

        self.step_reg = (((int(incr_int) & 0xFFFF) << FRAC_W) + (int(incr_frac) & mask(FRAC_W))
                         + signed(rate_trim, FRAC_W)) & mask(TS_W)
        self.trim1 = (int(trim[0]), signed(trim[1], 32))
        self.load1 = (int(load[0]), int(load[1]) & mask(TS_W))
        self.addend = ((step >> FRAC_W) + (trim1[1] if trim1[0] else 0)) & mask(TS_W)
        self.trim2 = trim1[0]
        self.load2 = load1
        if load2[0]:
            self.fraction, self.carry = 0, 0
            self.time = load2[1]
        else:
            total = fraction + (step & mask(FRAC_W))
            self.fraction, self.carry = total & mask(FRAC_W), total >> FRAC_W
            self.time = (time + addend + carry) & mask(TS_W)
        if trim2 or load2[0]:
            self.epoch = (self.epoch + 1) & mask(EPOCH_W)


class Timeline:
    """Time and epoch of every cycle from a reset, for the testbench

    first_cycle is the first cycle whose registers were updated by an edge
    that sampled rst_n high. Configuration values, trims and loads are given
    with the cycle in which they are presented to the time base.
    """

    def __init__(self, first_cycle, incr_int=0x930, incr_frac=0xF0F0F0F1, rate_trim=0):
        self.counter = Counter()
        self.cycle = first_cycle - 1  # registers still hold their reset values
        self.config = [incr_int, incr_frac, rate_trim]
        self.changes = {}
        self.history = {self.cycle: (0, 0)}

    def set_increment(self, cycle, incr_int, incr_frac, rate_trim=None):
        self.changes.setdefault(cycle, {})["incr"] = (incr_int, incr_frac, rate_trim)

    def trim(self, cycle, picoseconds):
        self.changes.setdefault(cycle, {})["trim"] = picoseconds

    def load(self, cycle, value):
        self.changes.setdefault(cycle, {})["load"] = value

    def at(self, cycle):
        """(time, epoch) shown during the given cycle"""
        if cycle in self.history:
            return self.history[cycle]
        assert cycle > self.cycle, "cycle before the model's present"
        while self.cycle < cycle:
            change = self.changes.pop(self.cycle, {})
            if "incr" in change:
                incr_int, incr_frac, rate_trim = change["incr"]
                self.config[0], self.config[1] = incr_int, incr_frac
                if rate_trim is not None:
                    self.config[2] = rate_trim
            trim = (1, change["trim"]) if "trim" in change else (0, 0)
            load = (1, change["load"]) if "load" in change else (0, 0)
            self.counter.edge(*self.config, trim=trim, load=load)
            self.cycle += 1
            self.history[self.cycle] = (self.counter.time, self.counter.epoch)
        return self.history[cycle]


def tod(t_event, phase_ps, tx_cal_ps):
    """Departure time of a TX start event"""
    return ts_add(t_event, phase_ps, tx_cal_ps)


def delay_ps(coarse, fp_pos, bw):
    """D = round(x x Ts / 1024), halves up, with x = coarse x 1024 + fp_pos"""
    x = signed((int(coarse) << FP_FRAC_W) + int(fp_pos), 27)
    return (x * 3125 + (1 << (5 + bw))) >> (6 + bw)


def toa(t_event, phase_ps, coarse, fp_pos, bw, rx_cal_ps):
    """Arrival time: t_base + D - rx_cal, modulo 2^48

    fp_pos is the first-path position in samples with FP_FRAC_W fraction
    bits and t_base is the stamped time plus the event phase.
    """
    return ts_add(t_event, phase_ps, delay_ps(coarse, fp_pos, bw), -int(rx_cal_ps))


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
