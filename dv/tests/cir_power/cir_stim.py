"""Synthetic CIRs and the beat driver shared by the CIR and detector tests."""
import numpy as np
from cocotb.triggers import FallingEdge

CIR_MAX = (1 << 17) - 1
CIR_MIN = -(1 << 17)


def synth_cir(rng, log2n, paths, noise_rms=0.0, peak_amp=60000.0, occupied=0.9, dc_null=0):
    """Band-limited CIR with paths given as (delay in samples, power in dB, phase).

    The tones carry a Hann taper, as the ingest's window would. Returns
    18-bit integer I and Q in natural time order. A negative delay wraps to
    the end of the CIR.
    """
    n = 1 << log2n
    half = int(n * occupied / 2)
    bins = np.arange(-half, half + 1)
    bins = bins[np.abs(bins) >= dc_null]
    spectrum = np.zeros(n, dtype=complex)
    for delay, gain_db, phase in paths:
        amp = 10.0 ** (gain_db / 20.0)
        spectrum[bins % n] += amp * np.exp(1j * phase) * np.exp(-2j * np.pi * bins * delay / n)
    taper = np.zeros(n)
    taper[bins % n] = 0.5 + 0.5 * np.cos(np.pi * bins / (half + 1))
    cir = np.fft.ifft(spectrum * taper)
    cir *= peak_amp / max(np.max(np.abs(cir)), 1e-12)
    if noise_rms > 0:
        cir += noise_rms / np.sqrt(2) * (rng.standard_normal(n) + 1j * rng.standard_normal(n))
    re = np.clip(np.round(cir.real), CIR_MIN, CIR_MAX).astype(int)
    im = np.clip(np.round(cir.imag), CIR_MIN, CIR_MAX).astype(int)
    return [int(v) for v in re], [int(v) for v in im]


def zero_inputs(dut):
    for name in ("in_valid", "in_re", "in_im", "in_idx", "in_last", "in_tag", "in_bw", "in_log2n",
                 "in_chain", "in_last_chain", "in_sat", "in_ovf", "in_bexp", "abort"):
        getattr(dut, name).value = 0
    if hasattr(dut, "in_zoom"):
        dut.in_zoom.value = 0


class BeatDriver:
    """Feeds chains into the power unit, one beat per ready cycle.

    The unit's ready is a register, so the value seen at the falling edge is
    the one sampled at the next rising edge.
    """

    def __init__(self, dut, rng=None, gap=0.0, stall_limit=20000):
        self.dut = dut
        self.stall_limit = stall_limit
        self.rng = rng
        self.gap = gap
        self.stall_cycles = 0
        self.beats = 0

    async def send_chain(self, re, im, log2n, order=None, tag=0, bw=2, chain=0, last_chain=True,
                         sat=False, ovf=False, bexp=0, sat_beat=None, ovf_beat=None, stop_after=None):
        dut = self.dut
        n = 1 << log2n
        order = list(range(n)) if order is None else list(order)
        pos = 0
        waiting = 0
        while pos < len(order):
            if stop_after is not None and pos >= stop_after:
                dut.in_valid.value = 0
                return pos
            idle = self.gap > 0 and self.rng is not None and self.rng.random() < self.gap
            if idle:
                dut.in_valid.value = 0
                await FallingEdge(dut.clk)
                continue
            index = order[pos]
            dut.in_valid.value = 1
            dut.in_re.value = re[index]
            dut.in_im.value = im[index]
            dut.in_idx.value = index
            dut.in_last.value = int(pos == len(order) - 1)
            dut.in_tag.value = tag
            dut.in_bw.value = bw
            dut.in_log2n.value = log2n
            dut.in_chain.value = chain
            dut.in_last_chain.value = int(last_chain)
            dut.in_sat.value = int(sat or (sat_beat is not None and pos == sat_beat))
            dut.in_ovf.value = int(ovf or (ovf_beat is not None and pos == ovf_beat))
            dut.in_bexp.value = bexp
            accepted = int(dut.in_ready.value) == 1
            await FallingEdge(dut.clk)
            if accepted:
                pos += 1
                self.beats += 1
                waiting = 0
            else:
                self.stall_cycles += 1
                waiting += 1
                assert waiting < self.stall_limit, f"beat {pos} not accepted for {waiting} cycles"
        dut.in_valid.value = 0
        dut.in_last.value = 0
        return pos
