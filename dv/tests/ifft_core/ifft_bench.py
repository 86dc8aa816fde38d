"""Cycle driver, output collector and NumPy reference for the IFFT testbench."""
import random

import cocotb

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import tb  # noqa: F401  (puts the model on the path)
from swrmodel.pkg import struct

INFO = struct("blk_info_t")
OUT_MAX = (1 << 17) - 1

# Spec tables: total stage shift per size and the peak bounds of the output shift
STAGE_SHIFT = {6: 4, 7: 4, 8: 5, 9: 6, 10: 7, 11: 8}
PEAK_BOUND = [92682, 46341, 23171, 11586, 5793, 2897, 1449, 725, 363, 182, 91, 46, 23]


def expected_bexp(log2n, peak):
    """Block exponent from the size and the input peak, as specified."""
    base = STAGE_SHIFT[log2n]
    gain = 0
    for extra in (1, 2, 3):
        index = log2n + 1 - base - extra
        if 0 <= index < len(PEAK_BOUND) and peak >= PEAK_BOUND[index]:
            gain = extra
    return base + gain


def reference(re, im):
    """Exact inverse transform of a block in subcarrier order, natural time order out."""
    spectrum = np.asarray(re, dtype=float) + 1j * np.asarray(im, dtype=float)
    return np.fft.ifft(np.fft.ifftshift(spectrum)) * len(spectrum)


def sqnr_db(ref, got):
    error = np.sum(np.abs(got - ref) ** 2)
    if error == 0:
        return float("inf")
    return 10 * np.log10(np.sum(np.abs(ref) ** 2) / error)


class Block:
    """One input block with its side information."""

    def __init__(self, re, im, tag=0, chain=0, peak=None, **info):
        self.re = [int(v) for v in re]
        self.im = [int(v) for v in im]
        self.log2n = len(self.re).bit_length() - 1
        true_peak = max(max(abs(v) for v in self.re), max(abs(v) for v in self.im))
        self.peak = true_peak if peak is None else peak
        self.info = dict(tag=tag, bw=info.get("bw", 2), tone_map=info.get("tone_map", 1),
                         log2n=self.log2n, chain=chain, zoom=info.get("zoom", 0),
                         zoom_pass=info.get("zoom_pass", 0), last_chain=info.get("last_chain", 0),
                         sat=info.get("sat", 0), ovf=0, peak=0, bexp=0)

    def info_word(self, last):
        fields = dict(self.info)
        fields["peak"] = self.peak if last else 0
        return INFO.pack(**fields)


def random_block(rng, log2n, tag=0, chain=0, scale=1.0):
    n_pts = 1 << log2n
    top = int(32768 * scale)
    re = rng.integers(-top, top, n_pts) if top > 0 else np.zeros(n_pts, int)
    im = rng.integers(-top, top, n_pts) if top > 0 else np.zeros(n_pts, int)
    return Block(re, im, tag=tag, chain=chain)


class Bench:
    """Drives blocks into the IFFT and collects output blocks, one cycle at a time."""

    def __init__(self, dut, seed=1, in_rate=1.0, out_rate=1.0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.in_rate = in_rate
        self.out_rate = out_rate
        self.queue = []
        self.beat = 0
        self.blocks_out = []
        self.current = []
        self.cycle = 0
        self.offering = False
        self.in_done = []
        self.in_end_cycle = []
        self.out_end_cycle = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.abort.value = 0
        dut.in_valid.value = 0
        dut.in_re.value = 0
        dut.in_im.value = 0
        dut.in_idx.value = 0
        dut.in_last.value = 0
        dut.in_info.value = 0
        dut.out_ready.value = 0
        await ClockCycles(dut.clk, 4)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def send(self, block):
        self.queue.append(block)

    def idle(self):
        return not self.queue and int(self.dut.busy.value) == 0

    async def step(self, abort=False):
        """Drive one cycle from a falling edge and record the transfers at the next rising edge."""
        dut = self.dut
        await FallingEdge(dut.clk)
        offer = bool(self.queue) and (self.offering or self.rng.random() < self.in_rate)
        if offer:
            block = self.queue[0]
            last = self.beat == (1 << block.log2n) - 1
            dut.in_valid.value = 1
            dut.in_re.value = block.re[self.beat] & 0xFFFF
            dut.in_im.value = block.im[self.beat] & 0xFFFF
            dut.in_idx.value = self.beat
            dut.in_last.value = int(last)
            dut.in_info.value = block.info_word(last)
        else:
            dut.in_valid.value = 0
        take_out = self.rng.random() < self.out_rate
        dut.out_ready.value = int(take_out)
        dut.abort.value = int(abort)
        await ReadOnly()
        self.cycle += 1
        if abort:
            self.beat = 0
            self.current = []
            self.offering = False
            return
        self.offering = offer and not int(dut.in_ready.value)
        if offer and int(dut.in_ready.value):
            self.beat += 1
            if self.beat == 1 << self.queue[0].log2n:
                self.in_done.append(self.queue.pop(0))
                self.in_end_cycle.append(self.cycle)
                self.beat = 0
        if take_out and int(dut.out_valid.value):
            self.current.append((int(dut.out_idx.value), dut.out_re.value.to_signed(),
                                 dut.out_im.value.to_signed(), int(dut.out_last.value),
                                 INFO.unpack(int(dut.out_info.value))))
            if int(dut.out_last.value):
                self.blocks_out.append(self.current)
                self.out_end_cycle.append(self.cycle)
                self.current = []

    async def run(self, limit=200000):
        """Step until every queued block has gone through and the IFFT is empty."""
        start = self.cycle
        while self.cycle - start < limit:
            await self.step()
            if not self.queue and int(self.dut.busy.value) == 0 and not self.current:
                break
        else:
            raise AssertionError(f"IFFT did not drain within {limit} cycles")
        await FallingEdge(self.dut.clk)


def check_block(log, block, beats, min_sqnr=60.0, exact=None):
    """Check one output block against NumPy and the spec rules; return the SQNR."""
    n_pts = 1 << block.log2n
    assert len(beats) == n_pts, f"{len(beats)} beats for a block of {n_pts}"
    indices = [beat[0] for beat in beats]
    assert sorted(indices) == list(range(n_pts)), "output indices are not a permutation"
    lasts = [beat[3] for beat in beats]
    assert lasts == [0] * (n_pts - 1) + [1], "last flag not on the final beat only"
    info = beats[-1][4]
    for position, beat in enumerate(beats):
        for name in ("tag", "bw", "tone_map", "log2n", "chain", "zoom", "zoom_pass", "last_chain", "sat"):
            assert beat[4][name] == block.info[name], \
                f"beat {position}: info.{name} {beat[4][name]}, sent {block.info[name]}"
    assert info["peak"] == block.peak, f"info.peak {info['peak']}, sent {block.peak}"
    bexp = info["bexp"]
    assert all(beat[4]["bexp"] == bexp for beat in beats), "bexp changes within a block"
    assert bexp == expected_bexp(block.log2n, block.peak), \
        f"bexp {bexp}, expected {expected_bexp(block.log2n, block.peak)}"
    flags = [beat[4]["ovf"] for beat in beats]
    assert all(a <= b for a, b in zip(flags, flags[1:])), "ovf falls within a block"
    got = np.zeros(n_pts, complex)
    for idx, re, im, _, _ in beats:
        got[idx] = complex(re, im)
    ref = reference(block.re, block.im)
    quality = sqnr_db(ref, got * 2.0 ** bexp)
    if exact is not None:
        want_re, want_im, want_bexp, want_ovf = exact
        assert bexp == want_bexp, f"bexp {bexp}, model {want_bexp}"
        assert flags[-1] == int(want_ovf), f"ovf {flags[-1]}, model {want_ovf}"
        bad = [n for n in range(n_pts) if got[n] != complex(want_re[n], want_im[n])]
        assert not bad, f"{len(bad)} samples differ from the model, first n={bad[0]}: " \
                        f"{got[bad[0]]} against {complex(want_re[bad[0]], want_im[bad[0]])}"
    if min_sqnr is not None:
        assert quality >= min_sqnr, f"SQNR {quality:.2f} dB below {min_sqnr} dB"
    return quality, flags[-1], got, bexp
