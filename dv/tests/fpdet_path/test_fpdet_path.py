"""First-path detection through the power store and the detector."""
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import tb  # noqa: F401  (puts the model on the path)
import integrity_ref

from swrmodel import channels, ingest, measure
from swrmodel.accuracy import DETECTOR, TAPER
from swrmodel.cir import RESET_DETECTOR, RESET_TAIL, detect_chain, detect_measurement, summarize
from tests.cir_power.cir_stim import BeatDriver, synth_cir, zero_inputs

DEFAULT_CFG = {
    "noise_k": 2560,  # 10 dB
    "peak_f": 655,  # -20 dB
    "window": 256,
    "precursor": 32,
    "min_snr": 64,  # 24 dB
    "tail_start": 0,
    "tail_log2len": 0,
    **integrity_ref.DEFAULTS,
}

CFG_PORTS = ("noise_k", "peak_f", "window", "precursor", "min_snr", "tail_start", "tail_log2len",
             *integrity_ref.DEFAULTS)

FIELDS = ("tag", "bw", "credible", "chain", "log2n", "cross_idx", "peak_idx", "fp_pwr", "snr",
          "los_ratio", "los_spacing", "bexp")


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.nprng = np.random.default_rng(seed)
        self.driver = BeatDriver(dut, self.rng)
        self.results = []
        self.ready_prob = 1.0
        self.releases = 0
        self.chain_reads = []
        self.chain_bmax_reads = []
        self.chain_search_reads = []
        self.chain_hold = []
        self.monitor_on = True

    async def reset(self, cycles=4):
        dut = self.dut
        zero_inputs(dut)
        dut.rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.configure(DEFAULT_CFG, [0] * 16)
        self.dut.out_ready.value = 0
        await self.reset()
        cocotb.start_soon(self.monitor())

    def configure(self, cfg, rx_cal):
        dut = self.dut
        for name in CFG_PORTS:
            getattr(dut, name).value = cfg.get(name, DEFAULT_CFG[name])
        packed = 0
        for entry, value in enumerate(rx_cal):
            packed |= (value & 0xFFFF) << (16 * entry)
        dut.rx_cal.value = packed

    async def monitor(self):
        """Collect results with random backpressure and count reads per chain."""
        dut = self.dut
        reads = bmax_reads = hold = 0
        while True:
            await FallingEdge(dut.clk)
            if int(dut.rst_n.value) == 0:
                reads = bmax_reads = hold = 0
                continue
            reads += int(dut.pwr_rd_en.value)
            bmax_reads += int(dut.bmax_rd_en.value)
            if int(dut.in_valid.value) and not int(dut.in_ready.value):
                hold += 1
            if int(dut.release_chain.value):
                self.releases += 1
                self.chain_reads.append(reads)
                self.chain_bmax_reads.append(bmax_reads)
                self.chain_hold.append(hold)
                reads = bmax_reads = hold = 0
            ready = self.rng.random() < self.ready_prob
            if int(dut.out_valid.value) and ready:
                flags = int(dut.out_flags.value)
                self.results.append({
                    "tag": int(dut.out_tag.value),
                    "bw": int(dut.out_bw.value),
                    "credible": int(dut.out_credible.value),
                    "chain": int(dut.out_chain.value),
                    "log2n": int(dut.out_log2n.value),
                    "cross_idx": signed(int(dut.out_cross_idx.value), 13),
                    "peak_idx": signed(int(dut.out_peak_idx.value), 13),
                    "fp_pwr": int(dut.out_fp_pwr.value),
                    "snr": int(dut.out_snr.value),
                    "los_ratio": int(dut.out_los_ratio.value),
                    "los_spacing": int(dut.out_los_spacing.value),
                    "bexp": int(dut.out_bexp.value),
                    "no_credible": (flags >> 7) & 1,
                    "wrapped": (flags >> 6) & 1,
                    "sat": (flags >> 5) & 1,
                    "ovf": (flags >> 4) & 1,
                    "fit_bits": flags & 0xF,
                    "integrity": int(dut.out_integrity.value),
                })
            dut.out_ready.value = int(ready)

    async def measure(self, chains, log2n, cfg, rx_cal, tag=5, bw=2, timeout=200000):
        """chains: list of dicts with re, im and optional chain, sat, ovf, bexp."""
        self.configure(cfg, rx_cal)
        summaries = []
        for position, chain in enumerate(chains):
            summaries.append(summarize(list(zip(chain["re"], chain["im"])), log2n, cfg["tail_start"],
                                       cfg["tail_log2len"], tag=tag, bw=bw,
                                       chain=chain.get("chain", position),
                                       last_chain=position == len(chains) - 1,
                                       bexp=chain.get("bexp", 0), sat=chain.get("sat", False),
                                       ovf=chain.get("ovf", False)))
        cfg = {**integrity_ref.DEFAULTS, **cfg}
        model = detect_measurement(summaries, cfg, rx_cal)
        expected = {key: int(getattr(model, key)) for key in FIELDS + ("no_credible", "wrapped", "sat", "ovf")}
        expected["integrity"] = integrity_ref.causes(summaries, model.chains, cfg)
        assert model.integrity == expected["integrity"], (
            f"the model gives causes {model.integrity:#x}, the reference {expected['integrity']:#x}")
        check_reads = [integrity_ref.prepath_reads(s, d, cfg) for s, d in zip(summaries, model.chains)]
        count = len(self.results)
        for position, chain in enumerate(chains):
            order = chain.get("order")
            await self.driver.send_chain(chain["re"], chain["im"], log2n, order=order, tag=tag, bw=bw,
                                         chain=chain.get("chain", position),
                                         last_chain=position == len(chains) - 1,
                                         sat=chain.get("sat", False), ovf=chain.get("ovf", False),
                                         bexp=chain.get("bexp", 0))
        for _ in range(timeout):
            if len(self.results) > count:
                break
            await FallingEdge(self.dut.clk)
        assert len(self.results) == count + 1, "no result from the detector"
        got = self.results[-1]
        for key, value in expected.items():
            assert got[key] == value, f"{key}: got {got[key]}, expected {value}\n got {got}\n want {expected}"
        assert got["fit_bits"] == 0
        block = (1 << log2n) // 64
        for reads in self.chain_reads[-len(chains):]:
            assert reads <= 2 * block + 18, f"{reads} power reads for block size {block}"
        search_reads = [total - check for total, check in zip(self.chain_bmax_reads[-len(chains):], check_reads)]
        self.chain_search_reads += search_reads
        for reads in search_reads:
            assert 0 <= reads <= 66, f"{reads} block-maximum reads by the search"
        self.last_model = model
        self.last_summaries = summaries
        return got, summaries


    async def send(self, chains, log2n, cfg, rx_cal, tag=5, bw=2, timeout=200000):
        """Send chains and return the detector's result, without the model."""
        self.configure(cfg, rx_cal)
        count = len(self.results)
        for position, chain in enumerate(chains):
            await self.driver.send_chain(chain["re"], chain["im"], log2n, order=chain.get("order"),
                                         tag=tag, bw=bw, chain=chain.get("chain", position),
                                         last_chain=position == len(chains) - 1)
        for _ in range(timeout):
            if len(self.results) > count:
                break
            await FallingEdge(self.dut.clk)
        assert len(self.results) == count + 1, "no result from the detector"
        block = (1 << log2n) // 64
        for reads in self.chain_reads[-len(chains):]:
            assert reads <= 2 * block + 18, f"{reads} power reads for block size {block}"
        return self.results[-1]


def shuffled_chain(bench, re, im, **extra):
    """A chain of the given samples, sent in a random order."""
    order = list(range(len(re)))
    bench.rng.shuffle(order)
    return dict(re=re, im=im, order=order, **extra)


def chain_of(bench, log2n, paths, noise_rms=40.0, peak_amp=60000.0, **extra):
    re, im = synth_cir(bench.nprng, log2n, paths, noise_rms=noise_rms, peak_amp=peak_amp)
    return shuffled_chain(bench, re, im, **extra)


def tail_cfg(log2n, **changes):
    cfg = dict(DEFAULT_CFG)
    n = 1 << log2n
    cfg["tail_start"] = n // 2
    cfg["tail_log2len"] = log2n - 2
    cfg["window"] = min(256, n // 2)
    cfg.update(changes)
    return cfg


@cocotb.test()
async def fpdet_single_path_every_size(dut):
    """One path at every size from 64 to 2048, two chains each."""
    bench = Bench(dut, 21)
    await bench.start()
    for log2n in range(6, 12):
        n = 1 << log2n
        delay = bench.rng.uniform(2, n / 8)
        chains = [chain_of(bench, log2n, [(delay, 0, bench.rng.uniform(0, 6.3))]) for _ in range(2)]
        got, _ = await bench.measure(chains, log2n, tail_cfg(log2n), [0] * 16)
        assert got["credible"] == 1
        assert abs(got["cross_idx"] - delay) < 3, f"crossing {got['cross_idx']} for delay {delay:.2f}"
        dut._log.info("size %d: delay %.2f, crossing %d, local peak %d, snr %d", n, delay,
                      got["cross_idx"], got["peak_idx"], got["snr"])


@cocotb.test()
async def fpdet_two_paths_10ns(dut):
    """Direct path 6 dB under an echo 10 ns later at 80 MHz (0.8 sample)."""
    bench = Bench(dut, 22)
    await bench.start()
    log2n = 10
    for trial in range(4):
        delay = 4.0 + trial * 0.3
        paths = [(delay, -6.0, 0.0), (delay + 0.8, 0.0, bench.rng.uniform(0, 6.3))]
        chains = [chain_of(bench, log2n, paths)]
        got, _ = await bench.measure(chains, log2n, tail_cfg(log2n), [0] * 16)
        assert got["credible"] == 1
        dut._log.info("direct %.2f: crossing %d, local peak %d, los ratio %d, spacing %d", delay,
                      got["cross_idx"], got["peak_idx"], got["los_ratio"], got["los_spacing"])


@cocotb.test()
async def fpdet_wrapped_first_path(dut):
    """A first path before index 0 appears at the end of the CIR as a negative delay."""
    bench = Bench(dut, 23)
    await bench.start()
    for log2n, delay in ((6, -1.5), (9, -3.0), (11, -6.2), (11, 0.3)):
        chains = [chain_of(bench, log2n, [(delay, -3.0, 0.0), (delay + 5, 0.0, 1.0)])]
        cfg = tail_cfg(log2n, window=min(64, (1 << log2n) // 2), precursor=16)
        got, _ = await bench.measure(chains, log2n, cfg, [0] * 16)
        assert got["credible"] == 1
        if delay < -1:
            assert got["wrapped"] == 1 and got["cross_idx"] < 0
        dut._log.info("size %d, delay %.1f: crossing %d, wrapped %d", 1 << log2n, delay, got["cross_idx"],
                      got["wrapped"])


@cocotb.test()
async def fpdet_saturated_and_overflowed(dut):
    """Saturated and overflowed chains are never chosen, even when earlier."""
    bench = Bench(dut, 24)
    await bench.start()
    log2n = 9
    chains = [
        chain_of(bench, log2n, [(3.0, 0, 0.0)], sat=True),
        chain_of(bench, log2n, [(3.0, 0, 1.0)], ovf=True),
        chain_of(bench, log2n, [(6.0, 0, 2.0)]),
        chain_of(bench, log2n, [(9.0, 0, 3.0)]),
    ]
    got, _ = await bench.measure(chains, log2n, tail_cfg(log2n), [0] * 16)
    assert got["credible"] == 1 and got["chain"] == 2
    assert got["sat"] == 1 and got["ovf"] == 1
    chains = [chain_of(bench, log2n, [(3.0, 0, 0.0)], sat=True, chain=0),
              chain_of(bench, log2n, [(3.0, 0, 0.0)], ovf=True, chain=1)]
    got, _ = await bench.measure(chains, log2n, tail_cfg(log2n), [0] * 16)
    assert got["credible"] == 0 and got["no_credible"] == 1
    dut._log.info("saturated and overflowed chains skipped")


@cocotb.test()
async def fpdet_undetectable(dut):
    """Noise only, a threshold above the peak, or too little SNR: invalid, never a number."""
    bench = Bench(dut, 25)
    await bench.start()
    log2n = 8
    noise = [chain_of(bench, log2n, [(5.0, 0, 0.0)], peak_amp=1.0, noise_rms=300.0) for _ in range(2)]
    got, _ = await bench.measure(noise, log2n, tail_cfg(log2n), [0] * 16)
    assert got["credible"] == 0 and got["no_credible"] == 1
    chains = [chain_of(bench, log2n, [(5.0, 0, 0.0)], noise_rms=10000.0)]
    got, model = await bench.measure(chains, log2n, tail_cfg(log2n, noise_k=0xFFFF), [0] * 16)
    cfg = tail_cfg(log2n, noise_k=0xFFFF)
    assert not detect_chain(model[0], cfg["noise_k"], cfg["peak_f"], cfg["window"], cfg["precursor"],
                            cfg["min_snr"], [0] * 16).found
    assert got["credible"] == 0
    got, _ = await bench.measure(chains, log2n, tail_cfg(log2n, min_snr=255), [0] * 16)
    assert got["credible"] == 0 and got["cross_idx"] == 0 and got["snr"] == 0
    dut._log.info("undetectable first paths give invalid results")


# Detector registers at their reset values
RESET_CFG = dict(DEFAULT_CFG, **RESET_DETECTOR, **RESET_TAIL)


def quiet_chain(bench, log2n, amplitude):
    """A chain whose every sample squares to a power word of 0."""
    n = 1 << log2n
    re = [bench.rng.randint(-amplitude, amplitude) for _ in range(n)]
    im = [bench.rng.randint(-amplitude, amplitude) for _ in range(n)]
    return shuffled_chain(bench, re, im)


@cocotb.test()
async def fpdet_zero_power(dut):
    """Chains whose every power word is 0 have no first path, with noise_k and min_snr at 0."""
    bench = Bench(dut, 31)
    await bench.start()
    log2n = 10
    # only the threshold's floor of 1 keeps a word of 0 from crossing
    open_cfg = dict(RESET_CFG, noise_k=0, min_snr=0)
    cases = (("all-zero tones", 0), ("noise below one power LSB", 22))
    for label, amplitude in cases:
        chains = [quiet_chain(bench, log2n, amplitude) for _ in range(4)]
        assert all(re * re + im * im < 1024 for chain in chains
                   for re, im in zip(chain["re"], chain["im"]))
        got = await bench.send(chains, log2n, open_cfg, [0] * 16)
        dut._log.info("%s on every chain: credible %d, crossing %d, snr %d", label,
                      got["credible"], got["cross_idx"], got["snr"])
        assert got["credible"] == 0 and got["no_credible"] == 1, f"{label}: {got}"
        assert got["cross_idx"] == 0 and got["peak_idx"] == 0 and got["snr"] == 0
        assert got["fp_pwr"] == 0 and got["los_ratio"] == 0 and got["integrity"] == 0

    # a real path on chain 2 alone must win over the silent chains around it
    chains = [quiet_chain(bench, log2n, 0), quiet_chain(bench, log2n, 22),
              chain_of(bench, log2n, [(9.0, 0, 0.7)], noise_rms=30.0), quiet_chain(bench, log2n, 0)]
    got = await bench.send(chains, log2n, open_cfg, [0] * 16)
    summary = summarize(list(zip(chains[2]["re"], chains[2]["im"])), log2n, open_cfg["tail_start"],
                        open_cfg["tail_log2len"], tag=5, bw=2, chain=2, last_chain=True)
    alone = detect_measurement([summary], open_cfg, [0] * 16)
    assert alone.credible, f"chain 2 alone is not credible, snr {alone.snr}"
    for key in FIELDS:
        assert got[key] == int(getattr(alone, key)), f"{key}: got {got[key]}, chain 2 alone gives {getattr(alone, key)}"
    dut._log.info("silent chains left out, chain %d credible at crossing %d", got["chain"],
                  got["cross_idx"])


def sparse_chain(bench, log2n, ones, path=None):
    """Power words of 0 but for a few of 1 at random places, and an optional (index, amplitude)."""
    n = 1 << log2n
    re = [0] * n
    im = [0] * n
    for index in bench.rng.sample(range(n), ones):
        re[index] = bench.rng.randint(32, 40)
    if path is not None:
        re[path[0]] = path[1]
    return shuffled_chain(bench, re, im)


@cocotb.test()
async def fpdet_floor_under_one_lsb(dut):
    """A tail floor under one power LSB is taken as one LSB, at the detector registers' reset values."""
    bench = Bench(dut, 33)
    await bench.start()
    for log2n in (6, 10, 11):
        n = 1 << log2n
        for ones in (1, 3, n // 16):
            chains = [sparse_chain(bench, log2n, ones) for _ in range(4)]
            got, summaries = await bench.measure(chains, log2n, RESET_CFG, [0] * 16)
            floors = [summary.noise_pwr for summary in summaries]
            dut._log.info("%d points, %d words of 1 a chain: floors %s, credible %d, snr %d",
                          n, ones, floors, got["credible"], got["snr"])
            assert all(floor < 16 for floor in floors)
            assert got["credible"] == 0 and got["no_credible"] == 1

        # a path of power 40 over such a floor reads snr L8(40) = 42, under the reset
        # min_snr, and one of power 90 reads 51, over it. At 64 points the tail holds the
        # path, which lifts the floor over one LSB, and the snr comes from that floor.
        for amplitude, power in ((286, 40), (429, 90)):
            index = bench.rng.randrange(min(n, 512))
            chains = [sparse_chain(bench, log2n, 3, path=(index, amplitude))]
            got, summaries = await bench.measure(chains, log2n, RESET_CFG, [0] * 16)
            summary = summaries[0]
            model = detect_chain(summary, RESET_CFG["noise_k"], RESET_CFG["peak_f"],
                                 RESET_CFG["window"], RESET_CFG["precursor"],
                                 RESET_CFG["min_snr"], [0] * 16)
            dut._log.info("%d points: a path of power %d over a floor of %d: credible %d, snr %d",
                          n, power, summary.noise_pwr, got["credible"], model.snr)
            assert summary.power[index] == power and (n == 64 or summary.noise_pwr < 16)
            assert model.credible == (power == 90) and got["credible"] == int(model.credible), got
            if model.credible:
                assert got["snr"] == model.snr and got["fp_pwr"] == power, got


@cocotb.test()
async def fpdet_combining(dut):
    """All chains credible against one credible, calibration and the tie rule."""
    bench = Bench(dut, 26)
    await bench.start()
    log2n = 10
    bw = 2
    paths = [(7.0, 0, 0.0)]
    same = [chain_of(bench, log2n, paths, noise_rms=0.0) for _ in range(4)]
    for chain in same:
        chain["re"], chain["im"] = same[0]["re"], same[0]["im"]
    got, _ = await bench.measure(same, log2n, tail_cfg(log2n), [0] * 16, bw=bw)
    assert got["chain"] == 0, "a tie must go to the first chain"
    cal = [0] * 16
    cal[4 * 2 + bw] = 12500
    got, _ = await bench.measure(same, log2n, tail_cfg(log2n), cal, bw=bw)
    assert got["chain"] == 2, "the calibrated earliest chain must win"
    cal[4 * 3 + bw] = 12500
    got, _ = await bench.measure(same, log2n, tail_cfg(log2n), cal, bw=bw)
    assert got["chain"] == 2, "a calibrated tie must go to the lower chain"
    mixed = [chain_of(bench, log2n, [(7.0 + c, 0, c)], noise_rms=30.0) for c in range(4)]
    mixed[0]["sat"] = True
    mixed[1]["ovf"] = True
    mixed[3]["ovf"] = True
    got, _ = await bench.measure(mixed, log2n, tail_cfg(log2n), [0] * 16, bw=bw)
    assert got["chain"] == 2
    dut._log.info("combining and ties checked")


@cocotb.test()
async def fpdet_stall_2048(dut):
    """Four 2048-point chains back to back: the IFFT is held only while the detector reads."""
    bench = Bench(dut, 27)
    await bench.start()
    log2n = 11
    chains = [chain_of(bench, log2n, [(40.0, -3, 0.0), (52.0, 0, 1.0)], noise_rms=30.0) for _ in range(4)]
    await bench.measure(chains, log2n, tail_cfg(log2n), [0] * 16, bw=3)
    holds = bench.chain_hold[-4:]
    dut._log.info("IFFT held %s cycles after each chain", holds)
    assert max(holds[:3]) < 120


@cocotb.test()
async def fpdet_stall_far_crossing(dut):
    """Crossing far from the window start and the peak: the hold stays short, few maxima are read."""
    bench = Bench(dut, 31)
    await bench.start()
    log2n = 11
    for direct, echo, window in ((60.0, 1800.0, 1800), (1500.0, 2010.0, 2000)):
        chains = [chain_of(bench, log2n, [(direct, -4, 0.3 * number), (echo, 0, 1.0)], noise_rms=30.0)
                  for number in range(4)]
        got, _ = await bench.measure(chains, log2n, tail_cfg(log2n, window=window), [0] * 16, bw=3)
        holds = bench.chain_hold[-4:]
        bmax_reads = bench.chain_search_reads[-4:]
        dut._log.info("window %d: crossing %d, IFFT held %s cycles, %s block-maximum reads by the search",
                      window, got["cross_idx"], holds, bmax_reads)
        assert got["credible"] == 1 and abs(got["cross_idx"] - direct) < 4
        assert max(holds[:3]) < 100
        assert max(bmax_reads) <= 16


@cocotb.test()
async def fpdet_abort_and_reset(dut):
    """Abort and reset in mid-measurement drop it, and the next one is clean."""
    bench = Bench(dut, 28)
    await bench.start()
    log2n = 9
    chains = [chain_of(bench, log2n, [(4.0 + c, 0, c)]) for c in range(3)]
    count = len(bench.results)
    await bench.driver.send_chain(chains[0]["re"], chains[0]["im"], log2n, last_chain=False)
    await bench.driver.send_chain(chains[1]["re"], chains[1]["im"], log2n, chain=1, last_chain=False,
                                  stop_after=200)
    dut.abort.value = 1
    await FallingEdge(dut.clk)
    dut.abort.value = 0
    got, _ = await bench.measure(chains[1:], log2n, tail_cfg(log2n), [0] * 16)
    assert len(bench.results) == count + 1

    # Abort with the result waiting
    bench.ready_prob = 0.0
    await bench.driver.send_chain(chains[0]["re"], chains[0]["im"], log2n)
    for _ in range(400):
        await FallingEdge(dut.clk)
        if int(dut.out_valid.value):
            break
    assert int(dut.out_valid.value) == 1
    dut.abort.value = 1
    await FallingEdge(dut.clk)
    dut.abort.value = 0
    assert int(dut.out_valid.value) == 0
    bench.ready_prob = 0.7
    await bench.measure(chains, log2n, tail_cfg(log2n), [0] * 16)

    # Reset while the detector searches
    await bench.driver.send_chain(chains[0]["re"], chains[0]["im"], log2n, last_chain=False)
    for _ in range(10):
        await FallingEdge(dut.clk)
    await bench.reset()
    await bench.measure(chains, log2n, tail_cfg(log2n), [0] * 16)
    dut._log.info("abort and reset checked, %d results", len(bench.results))


@cocotb.test()
async def fpdet_random(dut):
    """Random channels, sizes and settings against the model."""
    bench = Bench(dut, 29 + cocotb.RANDOM_SEED)
    await bench.start()
    bench.ready_prob = 0.6
    rng = bench.rng
    credible = 0
    for trial in range(60):
        log2n = rng.choice([6, 6, 7, 8, 9, 10, 11])
        n = 1 << log2n
        count = rng.randint(1, 4)
        chains = []
        base = rng.uniform(-4, n / 4)
        for number in range(count):
            paths = [(base + rng.uniform(0, 1), rng.uniform(-8, 0), rng.uniform(0, 6.3))]
            paths += [(base + rng.uniform(0.8, 20), rng.uniform(-6, 6), rng.uniform(0, 6.3))
                      for _ in range(rng.randint(0, 4))]
            chains.append(chain_of(bench, log2n, paths, noise_rms=rng.choice([0.0, 50.0, 500.0, 5000.0]),
                                   peak_amp=rng.choice([3000.0, 60000.0, 150000.0]),
                                   sat=rng.random() < 0.1, ovf=rng.random() < 0.1,
                                   bexp=rng.randrange(32), chain=number))
        cfg = {
            "noise_k": rng.choice([0, 256, 2560, 25600, rng.randrange(65536)]),
            "peak_f": rng.choice([0, 65, 655, 6554, rng.randrange(65536)]),
            "window": rng.choice([0, 1, 7, 64, 300, rng.randrange(2048)]),
            "precursor": rng.choice([0, 16, rng.randrange(2048)]),
            "min_snr": rng.choice([0, 40, 64, 120, rng.randrange(256)]),
            "tail_start": rng.randrange(2048),
            "tail_log2len": rng.randrange(16),
        }
        cal = [rng.randrange(-4000, 4000) for _ in range(16)]
        got, _ = await bench.measure(chains, log2n, cfg, cal, tag=trial, bw=rng.randrange(4))
        credible += got["credible"]
    dut._log.info("60 random measurements matched the model, %d credible", credible)


@cocotb.test()
async def fpdet_partial_block_miss(dut):
    """A block that crosses only before the window start is read, missed and passed over."""
    bench = Bench(dut, 30)
    await bench.start()
    log2n = 11
    n = 1 << log2n
    re = [40] * n
    im = [0] * n
    re[1000] = 60000
    re[990], re[991], re[992] = 20000, 30000, 25000
    re[899] = 59000
    cfg = tail_cfg(log2n, window=100, tail_start=1500, tail_log2len=8)
    chains = [dict(re=re, im=im)]
    got, _ = await bench.measure(chains, log2n, cfg, [0] * 16)
    assert got["credible"] == 1 and got["cross_idx"] == 990 and got["peak_idx"] == 991
    reads = bench.chain_reads[-1]
    dut._log.info("crossing %d after a missed partial block, %d power reads, IFFT held %d cycles",
                  got["cross_idx"], reads, bench.chain_hold[-1])
    assert reads > 32, "the partial first block was not read"

    # A window starting on the block boundary takes the early sample
    cfg = tail_cfg(log2n, window=105, tail_start=1500, tail_log2len=8)
    got, _ = await bench.measure(chains, log2n, cfg, [0] * 16)
    assert got["cross_idx"] == 899
    dut._log.info("window from the block start: crossing %d, %d power reads", got["cross_idx"],
                  bench.chain_reads[-1])


@cocotb.test()
async def fpdet_search_corners(dut):
    """Spikes around block and super-block edges, windows up to the whole CIR, against the model."""
    bench = Bench(dut, 32 + cocotb.RANDOM_SEED)
    await bench.start()
    rng = bench.rng
    for trial in range(40):
        log2n = rng.choice([6, 7, 9, 11, 11])
        n = 1 << log2n
        block = n // 64
        re = [rng.randrange(-60, 60) for _ in range(n)]
        im = [rng.randrange(-60, 60) for _ in range(n)]
        peak = rng.randrange(n)
        re[peak] = 100000
        # spikes just before and after block and super-block edges
        for _ in range(rng.randint(1, 6)):
            edge = rng.randrange(64) * block
            if rng.random() < 0.5:
                edge = rng.randrange(8) * 8 * block
            index = (edge + rng.choice([-2, -1, 0, 1, block - 1])) % n
            if index != peak:
                re[index] = rng.randrange(20000, 90000)
        window = min(2047, rng.choice([1, 2, block, 8 * block + 1, n - 1, n, 2047, rng.randrange(1, 2048)]))
        cfg = tail_cfg(log2n, window=window, peak_f=rng.choice([655, 6554, 30000, 60000]),
                       precursor=rng.choice([0, n // 4]), min_snr=0)
        got, _ = await bench.measure([dict(re=re, im=im)], log2n, cfg, [0] * 16, tag=trial)
    dut._log.info("40 spiky chains matched the model, at most %d power and %d block-maximum reads",
                  max(bench.chain_reads[-40:]), max(bench.chain_bmax_reads[-40:]))


@cocotb.test()
async def fpdet_model_chain(dut):
    """Channels of the accuracy recipe through the ingest and IFFT models, at the study settings."""
    bench = Bench(dut, 31)
    await bench.start()
    bench.ready_prob = 0.8
    rng = np.random.default_rng(20261220)
    credible = 0
    for trial, (log2n, bw_mhz, chain_count) in enumerate(
            [(10, 80, 4), (10, 80, 4), (10, 80, 2), (9, 40, 4), (8, 20, 2), (11, 160, 4)]):
        n = 1 << log2n
        channel = channels.random_channel(rng, n, bw_mhz, chain_count)
        tone_map = ingest.ToneMap.from_bins(log2n, take=channel.bins, taper=TAPER * n // 1024)
        path = ingest.ingest(tone_map, [channel.beats(c) for c in range(channel.chains)], 0)
        chains = []
        for number, chain in enumerate(path.chains):
            output, bexp, ovf = measure.cir_of_chain(chain.samples, log2n)
            chains.append(dict(re=[int(value[0]) for value in output], im=[int(value[1]) for value in output],
                               bexp=int(bexp), sat=bool(chain.sat), ovf=bool(ovf), chain=number))
        cfg = dict(DETECTOR, tail_start=n // 2, tail_log2len=log2n - 2, min_snr=64)
        got, _ = await bench.measure(chains, log2n, cfg, [0] * 16, tag=trial, bw=channels.bw_code(bw_mhz))
        credible += got["credible"]
        dut._log.info("%d points, %d chains: crossing %d on chain %d, true first path %.2f", n, chain_count,
                      got["cross_idx"], got["chain"], channel.first_path_delay)
    assert credible >= 5


def integrity_cfg(log2n, **changes):
    return tail_cfg(log2n, **{**integrity_ref.DEFAULTS, **changes})


async def expect_causes(bench, chains, log2n, cfg, rx_cal, bits, label, bw=2):
    """Run one measurement, then check its causes against the reference and the expected bits."""
    got, _ = await bench.measure(chains, log2n, cfg, rx_cal, bw=bw)
    assert got["credible"] == 1, f"{label}: no credible chain"
    assert got["integrity"] == bits, f"{label}: causes {got['integrity']:#x}, expected {bits:#x}"
    bench.dut._log.info("%s: causes %#x, crossing %d on chain %d", label, got["integrity"], got["cross_idx"],
                        got["chain"])
    return got


@cocotb.test()
async def fpdet_integrity_lead(dut):
    """A weak path far ahead of the peak sets the lead cause alone, and not with its enable clear."""
    bench = Bench(dut, 40)
    await bench.start()
    log2n = 10
    chains = [chain_of(bench, log2n, [(10.0, -15.0, 0.0), (60.0, 0.0, 1.0)])]
    await expect_causes(bench, chains, log2n, integrity_cfg(log2n), [0] * 16, integrity_ref.LEAD, "lead 50")
    await expect_causes(bench, chains, log2n, integrity_cfg(log2n, lead_en=0), [0] * 16, 0, "lead disabled")
    lead = integrity_ref.lead_of(bench.last_summaries[0], bench.last_model.chains[0], integrity_cfg(log2n))
    await expect_causes(bench, chains, log2n, integrity_cfg(log2n, lead_span=lead), [0] * 16, 0,
                        f"lead {lead} at a span of {lead}")
    await expect_causes(bench, chains, log2n, integrity_cfg(log2n, lead_span=lead - 1), [0] * 16,
                        integrity_ref.LEAD, f"lead {lead} at a span of {lead - 1}")


@cocotb.test()
async def fpdet_integrity_spread(dut):
    """One chain well ahead of the others sets the spread cause alone, in samples and by calibration."""
    bench = Bench(dut, 41)
    await bench.start()
    log2n = 10
    bw = 2

    # Chain 1 leads by 5 samples (62.5 ns); the runner-up arrives before and after the best
    delays = [12.0, 7.0, 13.0, 12.0]
    chains = [chain_of(bench, log2n, [(delay, 0.0, 0.3 * number)], chain=number)
              for number, delay in enumerate(delays)]
    await expect_causes(bench, chains, log2n, integrity_cfg(log2n), [0] * 16, integrity_ref.SPREAD,
                        "spread of 5 samples", bw=bw)
    await expect_causes(bench, chains, log2n, integrity_cfg(log2n, spread_en=0), [0] * 16, 0,
                        "spread disabled", bw=bw)
    await expect_causes(bench, chains[::-1], log2n, integrity_cfg(log2n), [0] * 16, integrity_ref.SPREAD,
                        "spread, best chain arriving third", bw=bw)

    # The gap equal to the span does not set the cause, one picosecond less does
    delays = [11.0, 7.0, 11.0]
    chains = [chain_of(bench, log2n, [(delay, 0.0, 0.2 * number)], chain=number)
              for number, delay in enumerate(delays)]
    got, _ = await bench.measure(chains, log2n, integrity_cfg(log2n), [0] * 16, bw=bw)
    times = sorted(d.calibrated_ps for d in bench.last_model.chains if d.credible)
    gap = times[1] - times[0]
    await expect_causes(bench, chains, log2n, integrity_cfg(log2n, spread_ps=gap), [0] * 16, 0,
                        f"gap {gap} ps at a span of {gap}", bw=bw)
    await expect_causes(bench, chains, log2n, integrity_cfg(log2n, spread_ps=gap - 1), [0] * 16,
                        integrity_ref.SPREAD, f"gap {gap} ps at a span of {gap - 1}", bw=bw)

    # Equal delays, chain 3 calibrated 60 ns earlier than the others
    same = [chain_of(bench, log2n, [(9.0, 0.0, 0.0)], noise_rms=0.0, chain=number) for number in range(4)]
    for chain in same:
        chain["re"], chain["im"] = same[0]["re"], same[0]["im"]
    cal = [0] * 16
    for number in range(3):
        cal[4 * number + bw] = -30000
    cal[4 * 3 + bw] = 30000
    got = await expect_causes(bench, same, log2n, integrity_cfg(log2n), cal, integrity_ref.SPREAD,
                              "chain 3 calibrated 60 ns earlier", bw=bw)
    assert got["chain"] == 3
    await expect_causes(bench, same, log2n, integrity_cfg(log2n), [0] * 16, 0, "four equal chains", bw=bw)

    # One credible chain never sets the cause
    chains = [chain_of(bench, log2n, [(7.0, 0.0, 0.0)], chain=0),
              chain_of(bench, log2n, [(20.0, 0.0, 0.0)], chain=1, sat=True)]
    await expect_causes(bench, chains, log2n, integrity_cfg(log2n), [0] * 16, 0, "one credible chain", bw=bw)


@cocotb.test()
async def fpdet_integrity_prepath(dut):
    """Energy under the threshold a few blocks before the first path sets the pre-path cause alone."""
    bench = Bench(dut, 42)
    await bench.start()
    log2n = 10
    # Energy 30 dB under the path in block 9, of blocks 7 to 10 read, or only block 10 with a span of 16
    chains = [chain_of(bench, log2n, [(150.0, -30.0, 0.5), (200.0, 0.0, 0.0)])]
    got = await expect_causes(bench, chains, log2n, integrity_cfg(log2n), [0] * 16, integrity_ref.PREPATH,
                              "energy 50 samples early")
    assert abs(got["cross_idx"] - 200) < 3
    await expect_causes(bench, chains, log2n, integrity_cfg(log2n, prepath_en=0), [0] * 16, 0,
                        "pre-path disabled")
    await expect_causes(bench, chains, log2n, integrity_cfg(log2n, prepath_span=16), [0] * 16, 0,
                        "span short of the energy")
    await expect_causes(bench, chains, log2n, integrity_cfg(log2n, prepath_k=0xFFFF), [0] * 16,
                        integrity_ref.PREPATH, "largest factor")
    await expect_causes(bench, [chain_of(bench, log2n, [(200.0, 0.0, 0.0)])], log2n, integrity_cfg(log2n),
                        [0] * 16, 0, "clean channel")

    # A one-sample path at 2048 points ends the search at its crossing, so the 8 reads show in full:
    # 7 cycles more than a check that reads no block
    log2n = 11
    n = 1 << log2n
    re = [40] * n
    im = [0] * n
    re[1000] = 60000
    holds = []
    for enable in (0, 1):
        cfg = integrity_cfg(log2n, window=100, tail_start=1500, tail_log2len=8, prepath_span=300,
                            prepath_en=enable)
        await bench.measure([dict(re=re, im=im, chain=0), dict(re=re, im=im, chain=1)], log2n, cfg, [0] * 16)
        holds.append(bench.chain_hold[-2])
    dut._log.info("one-sample path: IFFT held %d cycles without the pre-path check and %d with it, "
                  "%d block-maximum reads", holds[0], holds[1], bench.chain_bmax_reads[-2])
    assert holds[1] - holds[0] <= 7, holds


@cocotb.test()
async def fpdet_integrity_prepath_wrap(dut):
    """The pre-path span wraps circularly into the end of the CIR at 64 and 2048 points."""
    bench = Bench(dut, 43)
    await bench.start()
    cases = (
        # size, path, early energy, span, expected blocks
        (6, 2.0, 54.0, 20, None),
        # a span as long as the CIR, cut to the 8 blocks behind the guard
        (6, 2.0, 54.0, 64, None),
        (11, 3.0, 1990.0, 64, [62, 61]),
    )
    for log2n, path, early, span, blocks in cases:
        n = 1 << log2n
        chains = [chain_of(bench, log2n, [(early - n, -30.0, 0.5), (path, 0.0, 0.0)])]
        cfg = integrity_cfg(log2n, prepath_span=span)
        got = await expect_causes(bench, chains, log2n, cfg, [0] * 16, integrity_ref.PREPATH,
                                  f"{n} points, energy at {early:.0f}")
        read = integrity_ref.prepath_blocks(bench.last_summaries[0], bench.last_model.chains[0], cfg)
        dut._log.info("%d points: crossing %d, blocks %s read", n, got["cross_idx"], read)
        assert read[0] > read[-1] > 32, f"blocks {read} do not wrap"
        if blocks is not None:
            assert read == blocks, read
        await expect_causes(bench, chains, log2n, integrity_cfg(log2n, prepath_span=span, prepath_en=0),
                            [0] * 16, 0, f"{n} points, pre-path disabled")


def model_chains(channel, log2n):
    """Chains of a channel through the ingest and IFFT models, ready for the power unit."""
    n = 1 << log2n
    tone_map = ingest.ToneMap.from_bins(log2n, take=channel.bins, taper=TAPER * n // 1024)
    path = ingest.ingest(tone_map, [channel.beats(c) for c in range(channel.chains)], 0)
    chains = []
    for number, chain in enumerate(path.chains):
        output, bexp, ovf = measure.cir_of_chain(chain.samples, log2n)
        chains.append(dict(re=[int(value[0]) for value in output], im=[int(value[1]) for value in output],
                           bexp=int(bexp), sat=bool(chain.sat), ovf=bool(ovf), chain=number))
    return chains


@cocotb.test()
async def fpdet_integrity_guard_blocks(dut):
    """1024 points at 80 MHz, path at 2.4 samples, guard 4: the leading edge in block 63 is left out."""
    bench = Bench(dut, 44)
    await bench.start()
    log2n = 10
    n = 1 << log2n
    chains = model_chains(channels.single_path(2.4, n_fft=n, bw_mhz=80, snr_db=25.0, seed=3), log2n)
    cfg = integrity_cfg(log2n, **{**DETECTOR, "prepath_guard": 4})
    got = await expect_causes(bench, chains, log2n, cfg, [0] * 16, 0, "path at 2.4 samples, guard 4")
    summary = bench.last_summaries[0]
    detection = bench.last_model.chains[0]
    read = integrity_ref.prepath_blocks(summary, detection, cfg)
    threshold = integrity_ref.prepath_threshold(summary, cfg)
    dut._log.info("crossing %d, blocks %s read, block 63 maximum %d against %d", got["cross_idx"], read,
                  summary.block_max[63], threshold)
    assert 63 not in read and read
    assert summary.block_max[63] > threshold, "the leading edge no longer reaches block 63"


@cocotb.test()
async def fpdet_integrity_random(dut):
    """Random channels and integrity settings against the reference."""
    bench = Bench(dut, 45 + cocotb.RANDOM_SEED)
    await bench.start()
    bench.ready_prob = 0.7
    rng = bench.rng
    seen = 0
    for trial in range(40):
        log2n = rng.choice([6, 7, 9, 10, 11])
        n = 1 << log2n
        base = rng.uniform(-3, n / 8)
        chains = []
        for number in range(rng.randint(1, 4)):
            paths = [(base + rng.choice([0.0, rng.uniform(0, 12)]), rng.uniform(-6, 0), rng.uniform(0, 6.3))]
            paths += [(base + rng.uniform(1, 60), rng.uniform(-6, 6), rng.uniform(0, 6.3))
                      for _ in range(rng.randint(0, 3))]
            if rng.random() < 0.4:
                paths.append((base - rng.uniform(8, 300), rng.uniform(-40, -22), rng.uniform(0, 6.3)))
            chains.append(chain_of(bench, log2n, paths, noise_rms=rng.choice([20.0, 40.0, 300.0]),
                                   sat=rng.random() < 0.1, chain=number))
        cfg = tail_cfg(log2n, window=rng.choice([64, 256, rng.randrange(1, 2048)]),
                       precursor=rng.choice([0, 32, n // 4]), min_snr=rng.choice([0, 40, 64]),
                       lead_en=int(rng.random() < 0.8), spread_en=int(rng.random() < 0.8),
                       prepath_en=int(rng.random() < 0.8), lead_span=rng.choice([0, 4, 24, rng.randrange(2048)]),
                       spread_ps=rng.choice([0, 12500, 50000, rng.randrange(1 << 20)]),
                       prepath_span=rng.choice([1, 16, 64, n - 1, min(n, 2047), rng.randrange(2048)]),
                       prepath_guard=rng.choice([0, 1, 4, 8, rng.randrange(2048)]),
                       prepath_k=rng.choice([0, 0x100, 0x4000, 0xFFFF, rng.randrange(1 << 16)]))
        cal = [rng.randrange(-32768, 32768) for _ in range(16)]
        got, _ = await bench.measure(chains, log2n, cfg, cal, tag=trial, bw=rng.randrange(4))
        seen |= got["integrity"]
    dut._log.info("40 random measurements matched the reference, causes seen %#x", seen)
    assert seen == integrity_ref.LEAD | integrity_ref.SPREAD | integrity_ref.PREPATH
