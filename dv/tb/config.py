"""Block configuration shared by the testbench and the model"""

from dataclasses import dataclass, field

from swrmodel import channels
from swrmodel.integrity import Thresholds
from swrmodel.ingest import ToneMap
from swrmodel.refine import pulse_table, pulse_words

from . import regs

CODE_WORDS = 512


@dataclass
class DetectorConfig:
    noise_k: int = 4096  # 12 dB, unsigned 8.8
    peak_f: int = 8231  # -9 dB, unsigned 0.16
    window: int = 64
    precursor: int = 16
    min_snr: int = 40  # 5 log2 units, 15 dB
    tail_start: int = 512
    tail_log2len: int = 8

    def as_dict(self):
        return dict(noise_k=self.noise_k, peak_f=self.peak_f, window=self.window,
                    precursor=self.precursor, min_snr=self.min_snr)


@dataclass
class BlockConfig:
    maps: dict = field(default_factory=dict)  # index -> ToneMap
    pulses: dict = field(default_factory=dict)  # index -> pulse table P[0..64]
    tx_cal: list = field(default_factory=lambda: [0] * 16)
    rx_cal: list = field(default_factory=lambda: [0] * 16)
    detector: DetectorConfig = field(default_factory=DetectorConfig)
    gap_limit: int = 0x1000
    refine: bool = True
    fit_tol: int = 8
    path_thresh: int = 2072  # -15 dB
    tick: int = 0xA604
    xchg_timeout: int = 0x40D990
    report_timeout: int = 0xFFFFFF
    trim_frac: int = 0x20
    carrier_recip: int = 0
    integrity: Thresholds = None  # None leaves the integrity registers at reset
    # True writes a CIR_TAIL, DET_* or REFINE_CTRL register only if it differs from its reset
    detector_at_reset: bool = False

    @property
    def thresholds(self):
        return self.integrity or Thresholds()

    def add_map(self, index, tone_map):
        # each map gets its own aligned region of the code table
        if not self.maps:
            tone_map.base = 0
        else:
            last = max(m.base + m.n for m in self.maps.values())
            tone_map.base = (last + 15) & ~15
        self.maps[index] = tone_map
        self.pulses[index] = pulse_table(tone_map)
        return tone_map


def standard_map(log2n, bins=None, taper=0):
    """Map delivering the default tone set of a transform size"""
    bins = channels.default_tones(1 << log2n) if bins is None else bins
    return ToneMap.from_bins(log2n, take=bins, taper=taper)


async def program(host, config, enable=True):
    """Write the configuration through the host window and registers"""
    for index, tone_map in config.maps.items():
        words = tone_map.words()
        first = tone_map.base // 16
        for offset, word in enumerate(words):
            await host.write32(regs.WIN_TONE_MAP + 4 * (first + offset), word)
        await host.write32(regs.MAP_CTRL + 8 * index, regs.map_ctrl(1, tone_map.log2n, tone_map.base))
        await host.write32(regs.MAP_SIZE + 8 * index, regs.map_size(tone_map.tone_count, tone_map.taper))
        for offset, word in enumerate(pulse_words(config.pulses[index])):
            await host.write32(regs.WIN_PULSE + 128 * index + 4 * offset, word)
    for index in range(16):
        await host.write32(regs.TX_CAL + 4 * index, config.tx_cal[index] & 0xFFFF)
        await host.write32(regs.RX_CAL + 4 * index, config.rx_cal[index] & 0xFFFF)
    det = config.detector
    await host.write32(regs.INGEST_CTRL, config.gap_limit)
    for address, value in ((regs.CIR_TAIL, (det.tail_start & 0x7FF) | ((det.tail_log2len & 0xF) << 16)),
                           (regs.DET_NOISE_K, det.noise_k), (regs.DET_PEAK_F, det.peak_f),
                           (regs.DET_WINDOW, (det.window & 0x7FF) | ((det.precursor & 0x7FF) << 16)),
                           (regs.DET_MIN_SNR, det.min_snr),
                           (regs.REFINE_CTRL, (config.fit_tol & 0xFF) | ((config.path_thresh & 0xFFFF) << 16))):
        if not config.detector_at_reset or value != regs.RESET_VALUES[address]:
            await host.write32(address, value)
    await host.write32(regs.XCHG_TICK, config.tick)
    await host.write32(regs.XCHG_TIMEOUT, config.xchg_timeout)
    await host.write32(regs.XCHG_REPORT_TIMEOUT, config.report_timeout)
    await host.write32(regs.AVG_TRIM, config.trim_frac)
    await host.write32(regs.AVG_CARRIER_RECIP, config.carrier_recip)
    if config.integrity is not None:
        await program_integrity(host, config.integrity, host.full)
    if enable:
        await host.write32(regs.CTRL, regs.CTRL_INGEST | (regs.CTRL_REFINE if config.refine else 0))


async def program_integrity(host, thresholds, full=True):
    """Write the integrity registers, the RTT floor only where it exists"""
    for address, value in thresholds.registers():
        if address == regs.INTEG_RTT_FLOOR and not full:
            continue
        await host.write32(address, value)
