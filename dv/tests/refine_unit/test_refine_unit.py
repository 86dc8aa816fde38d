"""Directed tests of the refinement with zoom samples from NumPy"""

import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from refine_stim import Setup, accuracy_case, cal_offset

TABLE_WORDS = 32
WINDOW_WORDS = 8 * TABLE_WORDS
WIN_READ = 0
WIN_WRITE = 1
WIN_ACTION = 2
FLAG_NO_CREDIBLE = 0x80
FLAG_WRAPPED = 0x40
FLAG_SAT = 0x20
FLAG_OVF = 0x10
FLAG_FIT_REJECT = 0x08
FLAG_FIT_FALLBACK = 0x04


def idle_inputs(dut):
    for name in ("abort", "fp_valid", "best_valid", "req_ready", "zoom_valid", "zoom_last",
                 "zoom_zoom", "grant", "win_req", "res_ready", "zoom_sat", "zoom_ovf", "fp_integrity"):
        getattr(dut, name).value = 0


async def reset(dut, cycles=4):
    idle_inputs(dut)
    dut.rst_n.value = 0
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        assert int(dut.fp_ready.value) == 0, "fp_in ready during reset"
        assert int(dut.zoom_ready.value) == 0, "zoom_in ready during reset"
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


async def setup(dut, rx_cal=None):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.cfg_enable.value = 1
    dut.cfg_fit_tol.value = 8
    dut.cfg_path_thresh.value = 2072
    set_cal(dut, rx_cal or [0] * 16)
    await reset(dut)


def set_cal(dut, rx_cal):
    packed = 0
    for index, value in enumerate(rx_cal):
        packed |= (value & 0xFFFF) << (16 * index)
    dut.rx_cal.value = packed


async def window_access(dut, op, addr, wdata=0, limit=100000):
    dut.win_req.value = 1
    dut.win_op.value = op
    dut.win_addr.value = addr
    dut.win_wdata.value = wdata
    for _ in range(limit):
        await FallingEdge(dut.clk)
        if int(dut.win_ack.value):
            rdata = int(dut.win_rdata.value)
            err = int(dut.win_err.value)
            dut.win_req.value = 0
            await FallingEdge(dut.clk)
            return rdata, err
    raise AssertionError("window access never acknowledged")


async def load_table(dut, words, map_index):
    for j, word in enumerate(words):
        _, err = await window_access(dut, WIN_WRITE, TABLE_WORDS * map_index + j, word)
        assert err == 0
    dut._log.info("pulse table of map %d loaded", map_index)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Measurement:
    def __init__(self, setup, blocks, cross, peak=None, tag=0x5A, bw=2, det_chain=0,
                 best_chain=0, credible=True, flags=0, map_index=3, causes=0):
        self.setup = setup
        self.blocks = blocks
        self.cross = cross
        self.peak = cross if peak is None else peak
        self.tag = tag
        self.bw = bw
        self.det_chain = det_chain
        self.best_chain = best_chain
        self.credible = credible
        self.flags = flags
        self.map_index = map_index
        self.causes = causes


async def drive_fp(dut, meas):
    dut.fp_tag.value = meas.tag
    dut.fp_bw.value = meas.bw
    dut.fp_credible.value = int(meas.credible)
    dut.fp_chain.value = meas.det_chain
    dut.fp_log2n.value = meas.setup.log2n
    dut.fp_cross_idx.value = meas.cross & 0x1FFF
    dut.fp_peak_idx.value = meas.peak & 0x1FFF
    dut.fp_snr.value = 77
    dut.fp_los_ratio.value = 5
    dut.fp_los_spacing.value = 9
    dut.fp_flags.value = meas.flags
    dut.fp_integrity.value = meas.causes
    dut.fp_valid.value = 1
    while True:
        taken = int(dut.fp_ready.value)
        await FallingEdge(dut.clk)
        if taken:
            break
    dut.fp_valid.value = 0


async def serve_replay(dut, meas, rng, gaps):
    """Answer pass requests and stream each pass as one zoom block"""
    dut.best_valid.value = 1
    dut.best_chain.value = meas.best_chain
    dut.best_log2n.value = meas.setup.log2n
    dut.best_map.value = meas.map_index
    order = []
    sent = 0
    while sent < 8:
        while True:
            ready = rng.random() < 0.7
            dut.req_ready.value = int(ready)
            offered = int(dut.req_valid.value)
            pass_index = int(dut.req_pass.value)
            await FallingEdge(dut.clk)
            if ready and offered:
                order.append(pass_index)
                break
        dut.req_ready.value = 0
        pass_index = order[-1]
        samples, bexp = meas.blocks[pass_index]
        n = meas.setup.n
        dut.zoom_zoom.value = 1
        dut.zoom_pass.value = pass_index
        dut.zoom_bexp.value = bexp
        for index, (re, im) in enumerate(samples):
            while gaps and rng.random() < gaps:
                dut.zoom_valid.value = 0
                await FallingEdge(dut.clk)
            dut.zoom_valid.value = 1
            dut.zoom_re.value = re & 0x3FFFF
            dut.zoom_im.value = im & 0x3FFFF
            dut.zoom_idx.value = index
            dut.zoom_last.value = int(index == n - 1)
            await FallingEdge(dut.clk)
        dut.zoom_valid.value = 0
        dut.zoom_last.value = 0
        sent += 1
    assert order == list(range(8)), f"passes requested out of order: {order}"
    dut.grant.value = 1


async def run(dut, meas, rng=None, gaps=0.0, backpressure=0.3, limit=200000):
    """Offer one first path, serve the zoom, and return the result and fit cycles"""
    rng = rng or random.Random(1)
    await drive_fp(dut, meas)
    server = None
    if meas.credible and int(dut.cfg_enable.value):
        server = cocotb.start_soon(serve_replay(dut, meas, rng, gaps))
    cycles = 0
    fit_cycles = 0
    for _ in range(limit):
        ready = rng.random() >= backpressure
        dut.res_ready.value = int(ready)
        offered = int(dut.res_valid.value)
        if offered:
            result = dict(tag=int(dut.res_tag.value), ok=int(dut.res_ok.value),
                          chain=int(dut.res_chain.value),
                          fp_pos=signed(int(dut.res_fp_pos.value), 23),
                          snr=int(dut.res_snr.value), los_ratio=int(dut.res_los_ratio.value),
                          los_spacing=int(dut.res_los_spacing.value),
                          flags=int(dut.res_flags.value),
                          integrity=int(dut.res_integrity.value))
        await FallingEdge(dut.clk)
        cycles += 1
        if int(dut.grant.value):
            fit_cycles += 1
        if cycles % 5000 == 0:
            dut._log.info("cycle %d: unit state %s, fit state %s, paths %s", cycles,
                          dut.u_dut.state.value, dut.u_dut.u_fit.state.value,
                          dut.u_dut.u_fit.held.value)
        if ready and offered:
            dut.res_ready.value = 0
            assert int(dut.path_release.value) == 1, "no path_release after the result"
            dut.grant.value = 0
            dut.best_valid.value = 0
            await FallingEdge(dut.clk)
            assert int(dut.path_release.value) == 0
            assert int(dut.fp_ready.value) == 1, "not idle after the release"
            if server is not None:
                assert server.done()
            return result, cycles, fit_cycles
    raise AssertionError("no result")


def check_fitted(dut, meas, result, offset=0, fit_tol=8, label=""):
    valid, position, reject, fit = meas.setup.expect(meas.blocks, meas.cross, fit_tol, offset)
    dut._log.info("%s: model %s paths, first at %s, valid %d; design valid %d at %d",
                  label, len(fit.paths), position / 1024, valid, result["ok"], result["fp_pos"])
    assert result["tag"] == meas.tag
    assert result["ok"] == int(valid), f"{label}: valid {result['ok']} expected {valid}"
    assert result["fp_pos"] == position, f"{label}: fp_pos {result['fp_pos']} expected {position}"
    assert result["chain"] == meas.best_chain
    assert bool(result["flags"] & FLAG_FIT_REJECT) == reject
    assert result["snr"] == 77 and result["los_ratio"] == 5 and result["los_spacing"] == 9
    assert result["integrity"] == meas.causes, f"{label}: causes {result['integrity']:#x}"
    return valid, position


@cocotb.test()
async def test_single_path_delays(dut):
    """One path at many fractional delays, bit for bit and against the true delay"""
    await setup(dut)
    tone_map = Setup(log2n=8)
    await load_table(dut, tone_map.words, 3)
    rng = np.random.default_rng(7)
    for number, delay in enumerate((5.0, 5.125, 5.3, 5.5, 5.77, 5.9375, 6.61)):
        gain = np.exp(1j * rng.uniform(0, 2 * np.pi))
        blocks = tone_map.blocks(tone_map.spectrum([(delay, gain)]))
        meas = Measurement(tone_map, blocks, cross=int(np.floor(delay)), causes=number)
        result, cycles, fit_cycles = await run(dut, meas)
        valid, position = check_fitted(dut, meas, result, label=f"delay {delay}")
        error = position / 1024 - delay
        dut._log.info("delay %.4f: error %.4f sample, %d cycles, %d in the fit",
                      delay, error, cycles, fit_cycles)
        assert valid and abs(error) < 0.01


@cocotb.test()
async def test_two_paths_10ns(dut):
    """A direct path and an echo 10 ns later at 80 MHz (0.8 sample)"""
    await setup(dut)
    tone_map = Setup(log2n=10)
    await load_table(dut, tone_map.words, 3)
    for delay, echo, gain in ((4.3, 0.8, 0.7 * np.exp(2.1j)), (6.05, 0.8, 1.4 * np.exp(-1.0j))):
        paths = [(delay, 1.0), (delay + echo, gain)]
        blocks = tone_map.blocks(tone_map.spectrum(paths))
        meas = Measurement(tone_map, blocks, cross=int(np.floor(delay)))
        result, _, fit_cycles = await run(dut, meas)
        valid, position = check_fitted(dut, meas, result, label=f"direct {delay}")
        error_ns = (position / 1024 - delay) * 12.5
        dut._log.info("direct %.2f, echo +%.1f: error %.3f ns, %d fit cycles",
                      delay, echo, error_ns, fit_cycles)
        assert valid and abs(error_ns) < 0.6


@cocotb.test()
async def test_wrapped_first_path(dut):
    """A first path before index 0, wrapped to the end of the CIR"""
    await setup(dut)
    tone_map = Setup(log2n=8)
    await load_table(dut, tone_map.words, 3)
    for delay in (-1.3, -0.45, 0.2):
        blocks = tone_map.blocks(tone_map.spectrum([(delay, 0.8 - 0.5j)]))
        cross = int(np.floor(delay))
        meas = Measurement(tone_map, blocks, cross=cross,
                           flags=FLAG_WRAPPED if cross < 0 else 0)
        result, _, _ = await run(dut, meas, gaps=0.25)
        valid, position = check_fitted(dut, meas, result, label=f"delay {delay}")
        assert valid and abs(position / 1024 - delay) < 0.02
        assert bool(result["flags"] & FLAG_WRAPPED) == (cross < 0)


@cocotb.test()
async def test_fit_rejected(dut):
    """A crossing three samples late puts the fitted path beyond fit_tol"""
    await setup(dut)
    tone_map = Setup(log2n=8)
    await load_table(dut, tone_map.words, 3)
    delay = 7.4
    blocks = tone_map.blocks(tone_map.spectrum([(delay, 1.0)]))
    meas = Measurement(tone_map, blocks, cross=int(delay) + 3, causes=5)
    result, _, _ = await run(dut, meas)
    check_fitted(dut, meas, result, label="late crossing")
    assert result["ok"] == 0 and result["fp_pos"] == 0
    assert result["flags"] & FLAG_FIT_REJECT
    dut.cfg_fit_tol.value = 40
    result, _, _ = await run(dut, meas)
    check_fitted(dut, meas, result, fit_tol=40, label="late crossing, wide tolerance")
    assert result["ok"] == 1


@cocotb.test()
async def test_no_credible_chain(dut):
    """No credible chain gives an invalid result at once, without a zoom"""
    await setup(dut)
    tone_map = Setup(log2n=8)
    meas = Measurement(tone_map, None, cross=0, credible=False, flags=FLAG_NO_CREDIBLE | FLAG_SAT,
                       det_chain=2)
    result, cycles, _ = await run(dut, meas, backpressure=0.0)
    dut._log.info("invalid result after %d cycles", cycles)
    assert result["ok"] == 0 and result["fp_pos"] == 0
    assert result["flags"] == FLAG_NO_CREDIBLE | FLAG_SAT
    assert result["chain"] == 2 and result["integrity"] == 0
    assert cycles < 10
    assert int(dut.req_valid.value) == 0


@cocotb.test()
async def test_fallback_when_disabled(dut):
    """With the refinement disabled the detector's local peak is reported"""
    await setup(dut)
    dut.cfg_enable.value = 0
    tone_map = Setup(log2n=8)
    meas = Measurement(tone_map, None, cross=-3, peak=-2, det_chain=1, best_chain=3, causes=3)
    result, _, _ = await run(dut, meas)
    assert result["ok"] == 1 and result["fp_pos"] == -2 * 1024
    assert result["chain"] == 1 and result["integrity"] == 3
    assert result["flags"] & FLAG_FIT_FALLBACK


@cocotb.test()
async def test_calibration_offset(dut):
    """The detector's chain differs from the best chain and the calibration moves the window"""
    rx_cal = [0] * 16
    rx_cal[4 * 1 + 2] = -1234
    rx_cal[4 * 3 + 2] = 2990
    await setup(dut, rx_cal)
    tone_map = Setup(log2n=8)
    await load_table(dut, tone_map.words, 5)
    offset = cal_offset(rx_cal, 3, 1, 2)
    delay = 6.2
    blocks = tone_map.blocks(tone_map.spectrum([(delay, 1.0j)]))
    cross = int(np.floor(delay - offset / 1024))
    meas = Measurement(tone_map, blocks, cross=cross, det_chain=1, best_chain=3, map_index=5)
    result, _, _ = await run(dut, meas)
    dut._log.info("calibration offset %d/1024 sample", offset)
    valid, position = check_fitted(dut, meas, result, offset=offset, label="calibrated")
    assert valid and abs(position / 1024 - delay) < 0.02


@cocotb.test()
async def test_calibration_extremes(dut):
    """Calibration differences of +/-65,535 ps at every bandwidth move the window exactly"""
    await setup(dut)
    tone_map = Setup(log2n=8)
    await load_table(dut, tone_map.words, 5)
    cross = 40
    for bw in range(4):
        for best_cal, detector_cal in ((32767, -32768), (-32768, 32767)):
            rx_cal = [0] * 16
            rx_cal[4 * 1 + bw] = detector_cal
            rx_cal[4 * 3 + bw] = best_cal
            set_cal(dut, rx_cal)
            offset = cal_offset(rx_cal, 3, 1, bw)
            delay = cross + 0.3 + offset / 1024
            blocks = tone_map.blocks(tone_map.spectrum([(delay, 0.6 - 0.8j)]))
            meas = Measurement(tone_map, blocks, cross=cross, bw=bw, det_chain=1, best_chain=3,
                               map_index=5)
            label = f"bw {bw}, difference {best_cal - detector_cal}"
            dut._log.info("%s: offset %d/1024 sample, crossing %d", label, offset, cross)
            result, _, _ = await run(dut, meas)
            valid, position = check_fitted(dut, meas, result, offset=offset, label=label)
            assert valid and abs(position / 1024 - delay) < 0.02, f"{label}: first path at {position}"


@cocotb.test()
async def test_pulse_window(dut):
    """Host reads and writes of the pulse tables, and refused requests"""
    await setup(dut)
    rng = random.Random(3)
    written = {}
    for _ in range(60):
        addr = rng.randrange(WINDOW_WORDS)
        value = rng.getrandbits(32)
        _, err = await window_access(dut, WIN_WRITE, addr, value)
        assert err == 0
        written[addr] = value
    for addr, value in written.items():
        rdata, err = await window_access(dut, WIN_READ, addr)
        assert err == 0 and rdata == value, f"word {addr}: {rdata:#x} != {value:#x}"
    _, err = await window_access(dut, WIN_READ, WINDOW_WORDS)
    assert err == 1
    _, err = await window_access(dut, WIN_ACTION, 4)
    assert err == 1


@cocotb.test()
async def test_abort_and_reset_mid_measurement(dut):
    """Abort in the fit and reset in the zoom, each followed by a clean measurement"""
    await setup(dut)
    tone_map = Setup(log2n=8)
    await load_table(dut, tone_map.words, 3)
    blocks = tone_map.blocks(tone_map.spectrum([(5.4, 1.0), (6.6, 0.5j)]))
    meas = Measurement(tone_map, blocks, cross=5)

    for stop in ("abort", "reset"):
        await drive_fp(dut, meas)
        server = cocotb.start_soon(serve_replay(dut, meas, random.Random(2), 0.0))
        wait = 0
        while True:
            await FallingEdge(dut.clk)
            wait += 1
            if stop == "abort" and int(dut.grant.value) and wait > 3000:
                break
            if stop == "reset" and wait == 900:
                break
        if stop == "abort":
            dut.abort.value = 1
            await FallingEdge(dut.clk)
            dut.abort.value = 0
        else:
            server.kill()
            await reset(dut)
        server.kill()
        idle_inputs(dut)
        for _ in range(60):
            await FallingEdge(dut.clk)
            assert int(dut.res_valid.value) == 0
            assert int(dut.path_release.value) == 0
            assert int(dut.req_valid.value) == 0
        assert int(dut.fp_ready.value) == 1
        result, _, _ = await run(dut, meas)
        check_fitted(dut, meas, result, label=f"after {stop}")


class FineWatch:
    """Cycles of fine-port accesses, counted from the start of the watch"""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.accesses = []
        self.offers = []
        self.zoom_beats = []

    async def watch(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if int(dut.fine_en.value):
                self.accesses.append(self.cycle)
            if int(dut.res_valid.value):
                self.offers.append(self.cycle)
            if int(dut.zoom_valid.value) and int(dut.zoom_zoom.value):
                self.zoom_beats.append(self.cycle)

    def between(self, first, last):
        return [cycle for cycle in self.accesses if first <= cycle <= last]


@cocotb.test()
async def test_abort_in_fit_then_new_measurement(dut):
    """A measurement offered in the cycle after an abort in the fit owns the fine response alone"""
    await setup(dut)
    tone_map = Setup(log2n=8)
    await load_table(dut, tone_map.words, 3)
    first = Measurement(tone_map, tone_map.blocks(tone_map.spectrum([(5.4, 1.0), (6.6, 0.5j)])),
                        cross=5)
    second = Measurement(tone_map, tone_map.blocks(tone_map.spectrum([(7.2, 0.8), (8.1, -0.6)])),
                         cross=7, tag=0x33)
    watch = FineWatch(dut)
    cocotb.start_soon(watch.watch())

    await drive_fp(dut, first)
    server = cocotb.start_soon(serve_replay(dut, first, random.Random(5), 0.0))
    fit = 0
    while fit < 400:
        await FallingEdge(dut.clk)
        if int(dut.grant.value):
            fit += 1
    assert int(dut.res_valid.value) == 0, "the fit ended before the abort"
    assert watch.accesses, "no fine-port access before the abort"
    dut.abort.value = 1
    await FallingEdge(dut.clk)
    abort_cycle = watch.cycle
    dut.abort.value = 0
    server.kill()
    idle_inputs(dut)
    dut.grant.value = 0
    assert int(dut.fp_ready.value) == 1, "not idle in the cycle after the abort"

    # the new measurement starts at once; no access may come before its zoom
    zoom_seen = []

    async def first_zoom_beat():
        while not (int(dut.zoom_valid.value) and int(dut.zoom_zoom.value)):
            await FallingEdge(dut.clk)
        zoom_seen.append(watch.cycle)

    cocotb.start_soon(first_zoom_beat())
    result, _, _ = await run(dut, second, rng=random.Random(6))
    check_fitted(dut, second, result, label="after abort in the fit")
    stray = watch.between(abort_cycle, zoom_seen[0] - 1)
    assert not stray, f"fine-port accesses between the abort and the new zoom: {stray[:5]}"
    dut._log.info("abort in the fit at cycle %d, next zoom from cycle %d, result checked",
                  abort_cycle, zoom_seen[0])


@cocotb.test()
async def test_back_to_back_measurements(dut):
    """The second first path is offered as the first result is taken; no access crosses over"""
    await setup(dut)
    tone_map = Setup(log2n=8)
    await load_table(dut, tone_map.words, 3)
    cases = [Measurement(tone_map, tone_map.blocks(tone_map.spectrum(paths)), cross=cross,
                         tag=tag)
             for paths, cross, tag in (([(5.4, 1.0), (6.6, 0.5j)], 5, 0x11),
                                       ([(6.3, 0.7), (7.1, -0.9j)], 6, 0x12),
                                       ([(4.2, 1.0)], 4, 0x13))]
    watch = FineWatch(dut)
    cocotb.start_soon(watch.watch())
    spans = []
    for index, meas in enumerate(cases):
        start = watch.cycle
        result, cycles, fit_cycles = await run(dut, meas, rng=random.Random(10 + index),
                                               backpressure=0.0)
        check_fitted(dut, meas, result, label=f"back to back {index}")
        spans.append((start, watch.cycle))
        dut._log.info("measurement %d: %d cycles, %d in the fit", index, cycles, fit_cycles)
    for (start, end), (next_start, _) in zip(spans, spans[1:]):
        assert next_start == end, "the next first path was not offered at once"
    overlap = sorted(set(watch.accesses) & set(watch.offers))
    assert not overlap, f"fine-port access while a result was offered: {overlap[:5]}"
    # from a result offered to the next measurement's first zoom beat the port is idle
    for (start, end), (next_start, next_end) in zip(spans, spans[1:]):
        offered = min(cycle for cycle in watch.offers if start < cycle <= end)
        next_zoom = min(cycle for cycle in watch.zoom_beats if next_start < cycle <= next_end)
        stray = watch.between(offered, next_zoom - 1)
        assert not stray, f"fine-port access between measurements: {stray[:5]}"


@cocotb.test()
async def test_accuracy_channels(dut):
    """Multipath channels of the accuracy recipe on development seeds, bit for bit"""
    await setup(dut)
    loaded = False
    for seed in (3, 49, 112, 178):
        tone_map, blocks, combined, best, delay = accuracy_case(seed)
        if not loaded:
            await load_table(dut, tone_map.words, 2)
            loaded = True
        meas = Measurement(tone_map, blocks, cross=combined["cross"], peak=combined["peak"],
                           best_chain=best, map_index=2)
        result, cycles, fit_cycles = await run(dut, meas, rng=random.Random(seed))
        valid, position = check_fitted(dut, meas, result, label=f"seed {seed}")
        error = (position / 1024 - delay) * 12.5 if valid else float("nan")
        dut._log.info("seed %d: error %.3f ns, %d cycles, %d in the fit",
                      seed, error, cycles, fit_cycles)


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    """A first path and a window write offered in the first cycle after reset are taken"""
    await setup(dut)
    tone_map = Setup(log2n=8)
    meas = Measurement(tone_map, None, cross=0, credible=False, flags=FLAG_NO_CREDIBLE)
    idle_inputs(dut)
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.fp_valid.value = 1
    dut.fp_credible.value = 0
    dut.fp_flags.value = meas.flags
    dut.fp_tag.value = 0x21
    dut.win_req.value = 1
    dut.win_op.value = WIN_WRITE
    dut.win_addr.value = 77
    dut.win_wdata.value = 0x1234ABCD
    await FallingEdge(dut.clk)
    dut.fp_valid.value = 0
    assert int(dut.fp_ready.value) == 0, "first path not taken in the first cycle after reset"
    assert int(dut.win_ack.value) == 1, "window write not served after reset"
    dut.win_req.value = 0
    dut.res_ready.value = 1
    for _ in range(10):
        if int(dut.res_valid.value):
            break
        await FallingEdge(dut.clk)
    assert int(dut.res_valid.value) == 1 and int(dut.res_tag.value) == 0x21
    await FallingEdge(dut.clk)
    dut.res_ready.value = 0
    rdata, err = await window_access(dut, WIN_READ, 77)
    assert err == 0 and rdata == 0x1234ABCD


@cocotb.test()
async def test_exponent_alignment_and_silence(dut):
    """Passes with different block exponents, then a zoom of zeros, bit for bit"""
    await setup(dut)
    tone_map = Setup(log2n=8)
    await load_table(dut, tone_map.words, 3)
    blocks = tone_map.blocks(tone_map.spectrum([(4.6, 900.0), (5.9, 500.0j)]))
    base_exp = blocks[0][1]
    shifted = []
    for m, shift in enumerate((0, 1, -1, 2, 0, -2, 1, 3)):
        samples, _ = blocks[m]
        if shift >= 0:
            moved = [(re >> shift, im >> shift) for re, im in samples]
        else:
            limit = (1 << 17) - 1
            moved = [(max(-limit - 1, min(limit, re << -shift)),
                      max(-limit - 1, min(limit, im << -shift))) for re, im in samples]
        shifted.append((moved, base_exp + shift))
    dut._log.info("reference exponent %d, pass shifts 0 1 -1 2 0 -2 1 3", base_exp)
    meas = Measurement(tone_map, shifted, cross=4)
    result, _, _ = await run(dut, meas)
    check_fitted(dut, meas, result, label="mixed exponents")

    silent = [([(0, 0)] * tone_map.n, 0) for _ in range(8)]
    meas = Measurement(tone_map, silent, cross=4)
    result, _, fit_cycles = await run(dut, meas)
    check_fitted(dut, meas, result, label="zeros")
    dut._log.info("zero response: valid %d, %d fit cycles", result["ok"], fit_cycles)


@cocotb.test()
async def test_scan_ties(dut):
    """A zero response ties every scan point, so every scan takes fine point 2"""
    await setup(dut)
    dut.cfg_fit_tol.value = 255
    tone_map = Setup(log2n=8)
    await load_table(dut, tone_map.words, 3)
    silent = [([(0, 0)] * tone_map.n, 0) for _ in range(8)]
    for cross in (4, 9):
        meas = Measurement(tone_map, silent, cross=cross)
        result, _, fit_cycles = await run(dut, meas)
        base = cross - 4
        dut._log.info("crossing %d: first path at %d/1024, %d fit cycles", cross,
                      result["fp_pos"], fit_cycles)
        assert result["ok"] == 1 and result["fp_pos"] == base * 1024 + 2 * 128, (
            f"first path at {result['fp_pos']}, expected fine point 2 of base {base}")
        check_fitted(dut, meas, result, fit_tol=255, label=f"zeros at crossing {cross}")
