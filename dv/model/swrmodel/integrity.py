"""Ranging-integrity causes, thresholds, counters and interrupt"""

import os
import re
from dataclasses import dataclass, fields

from .pkg import PKG_DIR

# Cause bits of integ_t
LEAD = 1 << 0
SPREAD = 1 << 1
PREPATH = 1 << 2
RTT_FLOOR = 1 << 3
CAUSE_NAMES = ("lead", "spread", "prepath", "rtt_floor")
DETECTOR_CAUSES = LEAD | SPREAD | PREPATH

SPAN_MASK = (1 << 11) - 1
SPREAD_MASK = (1 << 20) - 1

# Registers, counters and interrupt
REG_CTRL = 0x0440
REG_LEAD = 0x0444
REG_SPREAD = 0x0448
REG_PREPATH = 0x044C
REG_PREPATH_K = 0x0450
REG_RTT_FLOOR = 0x0454
GUARD_LSB = 16
COUNTER_FIRST = 32
COUNTER_NAMES = ("INTEG_LEAD", "INTEG_SPREAD", "INTEG_PREPATH", "INTEG_RTT_FLOOR")
IRQ_BIT = 6
COUNTER_MOD = 1 << 32


def _reset_values():
    """INTEG_*_RESET of the register package"""
    with open(os.path.join(PKG_DIR, "swr_reg_pkg.sv"), encoding="utf-8") as handle:
        text = handle.read()
    values = {}
    pattern = r"localparam\s+logic\s*\[[^\]]+\]\s*INTEG_(\w+)_RESET\s*=\s*\d+'([dhb])([0-9a-fA-F_]+)\s*;"
    for name, base, digits in re.findall(pattern, text):
        values[name] = int(digits.replace("_", ""), {"d": 10, "h": 16, "b": 2}[base])
    return values


RESET = _reset_values()


def signed32(value):
    value = int(value) & 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


@dataclass
class DetectorChecks:
    """Integrity fields of det_cfg_t, register defaults unless given"""

    lead_en: bool = bool(RESET["CTRL"] & LEAD)
    spread_en: bool = bool(RESET["CTRL"] & SPREAD)
    prepath_en: bool = bool(RESET["CTRL"] & PREPATH)
    lead_span: int = RESET["LEAD"]
    spread_ps: int = RESET["SPREAD"]
    prepath_span: int = RESET["PREPATH_SPAN"]
    prepath_guard: int = RESET["PREPATH_GUARD"]
    prepath_k: int = RESET["PREPATH_K"]

    @classmethod
    def from_dict(cls, values):
        names = {f.name for f in fields(cls)}
        return cls(**{k: v for k, v in values.items() if k in names})

    def as_dict(self):
        return {f.name: getattr(self, f.name) for f in fields(self)}


@dataclass
class Thresholds:
    """Every integrity register, as you program them"""

    enable: int = RESET["CTRL"]
    lead_span: int = RESET["LEAD"]
    spread_ps: int = RESET["SPREAD"]
    prepath_span: int = RESET["PREPATH_SPAN"]
    prepath_guard: int = RESET["PREPATH_GUARD"]
    prepath_k: int = RESET["PREPATH_K"]
    rtt_floor: int = signed32(RESET["RTT_FLOOR"])

    def detector(self):
        return DetectorChecks(lead_en=bool(self.enable & LEAD),
                              spread_en=bool(self.enable & SPREAD),
                              prepath_en=bool(self.enable & PREPATH),
                              lead_span=self.lead_span, spread_ps=self.spread_ps,
                              prepath_span=self.prepath_span, prepath_guard=self.prepath_guard,
                              prepath_k=self.prepath_k)

    @property
    def rtt_floor_en(self):
        return bool(self.enable & RTT_FLOOR)

    def registers(self):
        """(offset, value) of every register write"""
        return ((REG_CTRL, self.enable & 0xF),
                (REG_LEAD, self.lead_span & SPAN_MASK),
                (REG_SPREAD, self.spread_ps & SPREAD_MASK),
                (REG_PREPATH, (self.prepath_span & SPAN_MASK) |
                 ((self.prepath_guard & SPAN_MASK) << GUARD_LSB)),
                (REG_PREPATH_K, self.prepath_k & 0xFFFF),
                (REG_RTT_FLOOR, self.rtt_floor & 0xFFFFFFFF))

    @staticmethod
    def reset_words(full=True):
        """Register values after reset; AP-lite reads 0 for check 4"""
        words = dict(Thresholds().registers())
        if not full:
            words[REG_CTRL] &= ~RTT_FLOOR
            words[REG_RTT_FLOOR] = 0
        return words


def floor_flag(rtt, floor, enabled=True):
    """Check 4: the signed RTT below the signed 32-bit floor"""
    return bool(enabled) and int(rtt) < signed32(floor)


def names(bits):
    return [name for index, name in enumerate(CAUSE_NAMES) if bits >> index & 1]


class HostCounters:
    """Counters 32 to 35 and the INTEGRITY cause, from the exchange records accepted"""

    def __init__(self):
        self.counts = [0, 0, 0, 0]
        self.flagged_records = 0

    def accept(self, bits):
        bits = int(bits) & 0xF
        for index in range(4):
            if bits >> index & 1:
                self.counts[index] = (self.counts[index] + 1) % COUNTER_MOD
        if bits:
            self.flagged_records += 1
        return bool(bits)

    def by_name(self):
        return dict(zip(COUNTER_NAMES, self.counts))
