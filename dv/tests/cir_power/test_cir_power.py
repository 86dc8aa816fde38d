"""Directed and random tests of the CIR power store."""
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import tb  # noqa: F401  (puts the model on the path)

from swrmodel.cir import PWR_MAX
from swrmodel.cir import summarize as model_summarize
from cir_stim import BeatDriver, synth_cir, zero_inputs


async def reset(dut, cycles=4):
    zero_inputs(dut)
    dut.release_chain.value = 0
    dut.pwr_rd_en.value = 0
    dut.pwr_rd_addr.value = 0
    dut.bmax_rd_en.value = 0
    dut.bmax_rd_addr.value = 0
    dut.rst_n.value = 0
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        assert int(dut.in_ready.value) == 0, "ready during reset"
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


async def setup(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.tail_start.value = 0
    dut.tail_log2len.value = 0
    await reset(dut)


def set_tail(dut, start, log2len):
    dut.tail_start.value = start
    dut.tail_log2len.value = log2len


async def wait_summary(dut, limit=10000):
    for _ in range(limit):
        if int(dut.sum_valid.value):
            return
        await FallingEdge(dut.clk)
    raise AssertionError("no chain summary")


async def check_chain(dut, expected, tag, chain, last_chain, bexp, bw, release_delay=0):
    """Compare the summary, every power word and every block maximum, then release."""
    await wait_summary(dut)
    n = 1 << expected["log2n"]
    got = {
        "tag": int(dut.sum_tag.value),
        "bw": int(dut.sum_bw.value),
        "chain": int(dut.sum_chain.value),
        "last_chain": int(dut.sum_last_chain.value),
        "log2n": int(dut.sum_log2n.value),
        "bexp": int(dut.sum_bexp.value),
        "sat": int(dut.sum_sat.value),
        "ovf": int(dut.sum_ovf.value),
        "peak_pwr": int(dut.sum_peak_pwr.value),
        "peak_idx": int(dut.sum_peak_idx.value),
        "noise_pwr": int(dut.sum_noise_pwr.value),
    }
    want = {
        "tag": tag,
        "bw": bw,
        "chain": chain,
        "last_chain": int(last_chain),
        "log2n": expected["log2n"],
        "bexp": bexp,
        "sat": int(expected["sat"]),
        "ovf": int(expected["ovf"]),
        "peak_pwr": expected["peak_pwr"],
        "peak_idx": expected["peak_idx"],
        "noise_pwr": expected["noise_pwr"],
    }
    assert got == want, f"summary {got} expected {want}"
    assert int(dut.in_ready.value) == 0, "ready high while the summary is held"

    # Read every power word, pipelined
    for index in range(n + 1):
        if index < n:
            dut.pwr_rd_en.value = 1
            dut.pwr_rd_addr.value = index
        else:
            dut.pwr_rd_en.value = 0
        await FallingEdge(dut.clk)
        if index < n:
            word = int(dut.pwr_rd_data.value)
            assert word == expected["pwr"][index], f"power[{index}] = {word}, expected {expected['pwr'][index]}"

    # Compare the super-block maxima
    packed = int(dut.super_max.value)
    for entry in range(8):
        word = (packed >> (24 * entry)) & 0xFFFFFF
        assert word == expected["smax"][entry], f"super max {entry} = {word}, expected {expected['smax'][entry]}"

    # Read the block maxima
    for entry in range(64):
        dut.bmax_rd_en.value = 1
        dut.bmax_rd_addr.value = entry
        await FallingEdge(dut.clk)
        dut.bmax_rd_en.value = 0
        word = int(dut.bmax_rd_data.value)
        assert word == expected["bmax"][entry], f"block max {entry} = {word}, expected {expected['bmax'][entry]}"

    for _ in range(release_delay):
        assert int(dut.sum_valid.value) == 1
        await FallingEdge(dut.clk)
    dut.release_chain.value = 1
    await FallingEdge(dut.clk)
    dut.release_chain.value = 0
    assert int(dut.sum_valid.value) == 0, "summary still valid after release"


def summarize(re, im, log2n, tail_start, tail_log2len, sat=False, ovf=False):
    """Expected power words, block maxima and summary from the reference model."""
    summary = model_summarize(list(zip(re, im)), log2n, tail_start, tail_log2len, sat=sat, ovf=ovf)
    return {
        "pwr": summary.power,
        "bmax": summary.block_max,
        "smax": summary.super_max,
        "peak_pwr": summary.peak_pwr,
        "peak_idx": summary.peak_idx,
        "noise_pwr": summary.noise_pwr,
        "log2n": log2n,
        "sat": summary.sat,
        "ovf": summary.ovf,
    }


def random_cir(rng, nprng, log2n):
    paths = [(rng.uniform(0, (1 << log2n) / 4), rng.uniform(-12, 0), rng.uniform(0, 6.3))
             for _ in range(rng.randint(1, 4))]
    return synth_cir(nprng, log2n, paths, noise_rms=rng.choice([0, 30, 300]),
                     peak_amp=rng.choice([2000.0, 60000.0, 130000.0]))


@cocotb.test()
async def power_every_size(dut):
    """Every size from 64 to 2048 in random order, checked word by word."""
    await setup(dut)
    rng = random.Random(11)
    nprng = np.random.default_rng(11)
    driver = BeatDriver(dut, rng, gap=0.1)
    for log2n in range(6, 12):
        n = 1 << log2n
        re, im = random_cir(rng, nprng, log2n)
        re[rng.randrange(n)] = -(1 << 17)
        order = list(range(n))
        rng.shuffle(order)
        start, log2len = rng.randrange(2048), rng.randrange(16)
        set_tail(dut, start, log2len)
        expected = summarize(re, im, log2n, start, log2len)
        dut._log.info("size %d, tail start %d, tail length 2^%d", n, start, log2len)
        await driver.send_chain(re, im, log2n, order=order, tag=log2n, bw=log2n % 4, chain=log2n % 4,
                                last_chain=log2n == 11, bexp=log2n + 3)
        await check_chain(dut, expected, log2n, log2n % 4, log2n == 11, log2n + 3, log2n % 4)
    dut._log.info("six sizes checked, %d beats", driver.beats)


@cocotb.test()
async def power_noise_window(dut):
    """Tail windows that wrap past N-1, exceed N, have length one or saturate the mean."""
    await setup(dut)
    rng = random.Random(12)
    nprng = np.random.default_rng(12)
    driver = BeatDriver(dut)
    cases = [
        (6, 61, 3), (6, 64 + 5, 2), (6, 0, 9), (6, 63, 0), (6, 2047, 6),
        (11, 2040, 5), (11, 2047, 11), (11, 1024, 15), (11, 3, 0),
        (8, 250, 4), (8, 1000, 8), (10, 1000, 7),
    ]
    for log2n, start, log2len in cases:
        n = 1 << log2n
        re, im = random_cir(rng, nprng, log2n)
        set_tail(dut, start, log2len)
        expected = summarize(re, im, log2n, start, log2len)
        dut._log.info("size %d, tail start %d, tail length 2^%d: noise %d", n, start, log2len,
                      expected["noise_pwr"])
        await driver.send_chain(re, im, log2n)
        await check_chain(dut, expected, 0, 0, True, 0, 2)

    # Full-scale tail saturates the 20.4 mean
    log2n = 7
    n = 1 << log2n
    re = [(1 << 17) - 1] * n
    im = [-(1 << 17)] * n
    set_tail(dut, 100, 4)
    expected = summarize(re, im, log2n, 100, 4)
    assert expected["noise_pwr"] == PWR_MAX
    await driver.send_chain(re, im, log2n)
    await check_chain(dut, expected, 0, 0, True, 0, 2)
    dut._log.info("saturated noise mean checked")


@cocotb.test()
async def power_saturation_and_flags(dut):
    """The one saturating sample, peak ties at the lowest index, and sticky flags."""
    await setup(dut)
    driver = BeatDriver(dut)
    log2n = 6
    n = 1 << log2n
    re = [0] * n
    im = [0] * n
    re[40], im[40] = -(1 << 17), -(1 << 17)
    re[9], im[9] = -(1 << 17), -(1 << 17)
    re[30], im[30] = -(1 << 17), (1 << 17) - 1
    set_tail(dut, 0, 6)
    expected = summarize(re, im, log2n, 0, 6, sat=True, ovf=True)
    assert expected["peak_pwr"] == PWR_MAX and expected["peak_idx"] == 9
    order = list(range(n))[::-1]
    await driver.send_chain(re, im, log2n, order=order, sat_beat=5, ovf_beat=63)
    await check_chain(dut, expected, 0, 0, True, 0, 2)

    # All-zero chain: peak at index 0
    re = [0] * n
    im = [0] * n
    expected = summarize(re, im, log2n, 0, 6)
    await driver.send_chain(re, im, log2n, order=list(range(n))[::-1])
    await check_chain(dut, expected, 0, 0, True, 0, 2)
    dut._log.info("saturation, ties and flags checked")


@cocotb.test()
async def power_stall_release(dut):
    """The next chain waits for the release and loses no beat."""
    await setup(dut)
    rng = random.Random(13)
    nprng = np.random.default_rng(13)
    driver = BeatDriver(dut)
    log2n = 11
    chains = [random_cir(rng, nprng, log2n) for _ in range(3)]
    set_tail(dut, 1792, 8)
    expected = [summarize(re, im, log2n, 1792, 8) for re, im in chains]

    async def feed():
        for chain, (re, im) in enumerate(chains):
            order = list(range(1 << log2n))
            rng.shuffle(order)
            await driver.send_chain(re, im, log2n, order=order, chain=chain, last_chain=chain == 2)

    feeder = cocotb.start_soon(feed())
    for chain in range(3):
        await check_chain(dut, expected[chain], 0, chain, chain == 2, 0, 2, release_delay=40)
    await feeder
    dut._log.info("three chains back to back, IFFT held for %d cycles", driver.stall_cycles)
    assert driver.stall_cycles > 2 * (2048 + 64 + 40)


@cocotb.test()
async def power_abort_and_reset(dut):
    """Abort and reset in mid-chain leave no trace in the next chain."""
    await setup(dut)
    rng = random.Random(14)
    nprng = np.random.default_rng(14)
    driver = BeatDriver(dut)
    log2n = 8
    set_tail(dut, 200, 5)

    re, im = random_cir(rng, nprng, log2n)
    await driver.send_chain(re, im, log2n, stop_after=100)
    dut.abort.value = 1
    await FallingEdge(dut.clk)
    dut.abort.value = 0
    re, im = random_cir(rng, nprng, log2n)
    await driver.send_chain(re, im, log2n)
    await check_chain(dut, summarize(re, im, log2n, 200, 5), 0, 0, True, 0, 2)
    dut._log.info("abort in mid-chain checked")

    # Abort while the summary is held
    re, im = random_cir(rng, nprng, log2n)
    await driver.send_chain(re, im, log2n)
    await wait_summary(dut)
    dut.abort.value = 1
    await FallingEdge(dut.clk)
    dut.abort.value = 0
    assert int(dut.sum_valid.value) == 0
    re, im = random_cir(rng, nprng, log2n)
    await driver.send_chain(re, im, log2n)
    await check_chain(dut, summarize(re, im, log2n, 200, 5), 0, 0, True, 0, 2)
    dut._log.info("abort with the summary held checked")

    # Reset in mid-chain, then a beat offered in the first cycle after reset
    re, im = random_cir(rng, nprng, log2n)
    await driver.send_chain(re, im, log2n, stop_after=37)
    await reset(dut)
    assert int(dut.in_ready.value) == 1, "not ready after reset"
    re, im = random_cir(rng, nprng, log2n)
    await driver.send_chain(re, im, log2n)
    await check_chain(dut, summarize(re, im, log2n, 200, 5), 0, 0, True, 0, 2)
    dut._log.info("reset in mid-chain checked")
