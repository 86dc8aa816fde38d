"""IFFT unit tests: accuracy against NumPy, streaming, stalls, corner inputs and abort."""
import numpy as np
import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from ifft_bench import Bench, Block, OUT_MAX, check_block, random_block, reference
from swrmodel import ifft as model

SIZES = range(6, 12)


@cocotb.test()
async def ifft_sqnr_sizes(dut):
    """Full-scale random blocks at every size reach 60 dB against NumPy."""
    bench = Bench(dut, seed=11)
    await bench.start()
    rng = np.random.default_rng(11)
    blocks = [random_block(rng, log2n, tag=log2n) for log2n in SIZES for _ in range(2)]
    for block in blocks:
        bench.send(block)
    await bench.run()
    assert len(bench.blocks_out) == len(blocks)
    worst = {}
    for block, beats in zip(blocks, bench.blocks_out):
        quality, ovf, _, bexp = check_block(dut._log, block, beats)
        assert ovf == 0, f"overflow flagged on random input at {1 << block.log2n} points"
        worst[block.log2n] = min(worst.get(block.log2n, 1e9), quality)
        dut._log.info("%4d points: SQNR %.2f dB, bexp %d", 1 << block.log2n, quality, bexp)
    for log2n in SIZES:
        dut._log.info("worst SQNR at %4d points: %.2f dB", 1 << log2n, worst[log2n])


@cocotb.test()
async def ifft_stream_stalls(dut):
    """Back-to-back blocks with size changes and random stalls on both ports."""
    rng = np.random.default_rng(23)
    for in_rate, out_rate in ((1.0, 1.0), (0.7, 0.5), (0.4, 0.9)):
        bench = Bench(dut, seed=int(in_rate * 10 + out_rate * 100), in_rate=in_rate, out_rate=out_rate)
        await bench.start()
        sizes = [6, 6, 7, 9, 8, 11, 6, 6, 10, 10, 7]
        blocks = [random_block(rng, log2n, tag=index, chain=index % 4, scale=rng.uniform(0.05, 1.0))
                  for index, log2n in enumerate(sizes)]
        for block in blocks:
            bench.send(block)
        await bench.run()
        assert len(bench.blocks_out) == len(blocks)
        for block, beats in zip(blocks, bench.blocks_out):
            quality, _, _, bexp = check_block(dut._log, block, beats, min_sqnr=55.0)
            dut._log.info("rates %.1f/%.1f, %4d points: SQNR %.2f dB, bexp %d",
                          in_rate, out_rate, 1 << block.log2n, quality, bexp)
        dut._log.info("rates %.1f/%.1f: %d blocks in %d cycles", in_rate, out_rate, len(blocks), bench.cycle)


@cocotb.test()
async def ifft_throughput(dut):
    """Blocks of one size stream at one beat per cycle."""
    bench = Bench(dut, seed=3)
    await bench.start()
    rng = np.random.default_rng(3)
    for log2n in (6, 11):
        start = bench.cycle
        blocks = [random_block(rng, log2n, tag=k) for k in range(4)]
        for block in blocks:
            bench.send(block)
        await bench.run()
        cycles = bench.cycle - start
        n_pts = 1 << log2n
        dut._log.info("%d blocks of %d points in %d cycles", len(blocks), n_pts, cycles)
        assert cycles <= len(blocks) * n_pts + n_pts + 200, "blocks of one size do not stream"
        for block, beats in zip(blocks, bench.blocks_out[-len(blocks):]):
            check_block(dut._log, block, beats)
        latency = bench.out_end_cycle[-1] - bench.in_end_cycle[-1]
        dut._log.info("%d points: last output %d cycles after the last input", n_pts, latency)


@cocotb.test()
async def ifft_impulse_tone(dut):
    """A single bin gives a tone within 1 LSB, a linear phase an impulse within 3 LSB."""
    bench = Bench(dut, seed=5)
    await bench.start()
    blocks = []
    for log2n in SIZES:
        n_pts = 1 << log2n
        for bin_index in (0, 1, n_pts // 2 - 1, -n_pts // 2, -3):
            re = np.zeros(n_pts, int)
            im = np.zeros(n_pts, int)
            re[bin_index + n_pts // 2] = 30000
            im[bin_index + n_pts // 2] = -12000
            blocks.append(Block(re, im, tag=len(blocks)))
        delay = 5 + log2n
        bins = np.arange(n_pts) - n_pts // 2
        phase = np.exp(-2j * np.pi * bins * delay / n_pts) * 20000
        blocks.append(Block(np.round(phase.real), np.round(phase.imag), tag=len(blocks)))
    for block in blocks:
        bench.send(block)
    await bench.run()
    for index, (block, beats) in enumerate(zip(blocks, bench.blocks_out)):
        _, ovf, got, bexp = check_block(dut._log, block, beats, min_sqnr=None)
        assert ovf == 0
        want = reference(block.re, block.im) / 2.0 ** bexp
        worst = np.max(np.maximum(np.abs(got.real - want.real), np.abs(got.imag - want.imag)))
        limit = 3.0 if index % 6 == 5 else 1.0
        assert worst <= limit, f"{1 << block.log2n} points: error {worst:.2f} LSB"
    dut._log.info("%d tone and impulse blocks within their bounds", len(blocks))


@cocotb.test()
async def ifft_saturated_input(dut):
    """Full-scale corners never overflow; an understated peak saturates and sets ovf."""
    bench = Bench(dut, seed=7, in_rate=0.8, out_rate=0.8)
    await bench.start()
    rng = np.random.default_rng(7)
    corner = []
    for log2n in SIZES:
        n_pts = 1 << log2n
        signs_re = rng.choice([-32768, 32767], n_pts)
        signs_im = rng.choice([-32768, 32767], n_pts)
        corner.append(Block(signs_re, signs_im, tag=log2n))
        corner.append(Block(np.full(n_pts, -32768), np.full(n_pts, -32768), tag=log2n + 16))
    for block in corner:
        bench.send(block)
    await bench.run()
    for block, beats in zip(corner, bench.blocks_out):
        quality, ovf, _, _ = check_block(dut._log, block, beats, min_sqnr=55.0)
        assert ovf == 0, f"corner input overflowed at {1 << block.log2n} points"
        dut._log.info("corner input, %4d points: SQNR %.2f dB, no overflow", 1 << block.log2n, quality)
    done = len(bench.blocks_out)
    low = []
    for log2n in (7, 8, 11):
        n_pts = 1 << log2n
        re = np.full(n_pts, 30000)
        im = rng.integers(-30000, 30000, n_pts)
        low.append(Block(re, im, tag=40 + log2n, peak=600))
    for block in low:
        bench.send(block)
    await bench.run()
    for block, beats in zip(low, bench.blocks_out[done:]):
        _, ovf, got, bexp = check_block(dut._log, block, beats, min_sqnr=None)
        assert ovf == 1, f"saturation not flagged at {1 << block.log2n} points"
        want = reference(block.re, block.im) / 2.0 ** bexp
        assert np.any(np.abs(want.real) > OUT_MAX + 4), "test block does not exceed the output range"
        for part_got, part_want in ((got.real, want.real), (got.imag, want.imag)):
            over = np.abs(part_want) > OUT_MAX + 4
            assert np.all(part_got[over] == np.where(part_want[over] > 0, OUT_MAX, -OUT_MAX - 1)), \
                "saturated outputs wrapped"
        dut._log.info("understated peak, %4d points: flagged, %d samples clipped",
                      1 << block.log2n, int(np.sum(np.abs(want.real) > OUT_MAX + 4)))


@cocotb.test()
async def ifft_abort(dut):
    """Abort mid-input and mid-output empties the IFFT, and the next block is correct."""
    rng = np.random.default_rng(9)
    bench = Bench(dut, seed=9, in_rate=0.9, out_rate=0.7)
    await bench.start()
    for cut in (100, 1500, 2600, 5000):
        bench.send(random_block(rng, 11, tag=1))
        bench.send(random_block(rng, 8, tag=2))
        for _ in range(cut):
            await bench.step()
        await bench.step(abort=True)
        bench.queue.clear()
        await FallingEdge(dut.clk)
        assert int(dut.busy.value) == 0, "busy after abort"
        assert int(dut.out_valid.value) == 0, "output after abort"
        kept = len(bench.blocks_out)
        follow = [random_block(rng, 7, tag=3), random_block(rng, 10, tag=4)]
        for block in follow:
            bench.send(block)
        await bench.run()
        assert len(bench.blocks_out) == kept + len(follow), "blocks lost or left over after abort"
        for block, beats in zip(follow, bench.blocks_out[kept:]):
            check_block(dut._log, block, beats)
        dut._log.info("abort after %d cycles: %d blocks out before it, next blocks correct", cut, kept)


@cocotb.test()
async def ifft_reset_mid_traffic(dut):
    """Reset in mid-traffic, then a block whose first beat comes right after reset."""
    rng = np.random.default_rng(13)
    bench = Bench(dut, seed=13)
    await bench.start()
    bench.send(random_block(rng, 11))
    for _ in range(3000):
        await bench.step()
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    await FallingEdge(dut.clk)
    assert int(dut.in_ready.value) == 0, "input ready during reset"
    dut.rst_n.value = 1
    bench.queue.clear()
    bench.offering = False
    bench.beat = 0
    bench.current = []
    kept = len(bench.blocks_out)
    block = random_block(rng, 9)
    bench.send(block)
    await bench.run()
    assert len(bench.blocks_out) == kept + 1
    check_block(dut._log, block, bench.blocks_out[-1])
    dut._log.info("block after reset correct")


def model_result(block):
    natural, bexp, ovf = model.transform(list(zip(block.re, block.im)), block.log2n, peak=block.peak)
    return [v[0] for v in natural], [v[1] for v in natural], bexp, ovf


@cocotb.test()
async def ifft_bit_exact(dut):
    """Every output equals the reference model bit for bit, with stalls and mixed sizes."""
    bench = Bench(dut, seed=17, in_rate=0.8, out_rate=0.7)
    await bench.start()
    rng = np.random.default_rng(17)
    blocks = [random_block(rng, log2n, tag=log2n) for log2n in SIZES]
    blocks += [random_block(rng, log2n, tag=20 + k, scale=rng.uniform(0.01, 0.5))
               for k, log2n in enumerate((11, 7, 9, 6, 8, 10))]
    n_pts = 256
    tone = np.zeros(n_pts, int)
    tone[n_pts // 2 + 3] = 25000
    blocks.append(Block(tone, -tone, tag=40))
    blocks.append(Block(np.full(128, 30000), rng.integers(-30000, 30000, 128), tag=41, peak=600))
    for block in blocks:
        bench.send(block)
    await bench.run()
    assert len(bench.blocks_out) == len(blocks)
    for block, beats in zip(blocks, bench.blocks_out):
        check_block(dut._log, block, beats, min_sqnr=None, exact=model_result(block))
        dut._log.info("%4d points, tag %d: equal to the model", 1 << block.log2n, block.info["tag"])


@cocotb.test()
async def ifft_random_mix(dut):
    """Random sizes, rates and aborts; every block that completes equals the model."""
    rng = np.random.default_rng(29)
    bench = Bench(dut, seed=29)
    await bench.start()
    checked = 0
    dropped = 0
    for round_index in range(12):
        bench.in_rate = float(rng.choice([1.0, 0.9, 0.5]))
        bench.out_rate = float(rng.choice([1.0, 0.8, 0.4]))
        blocks = [random_block(rng, int(rng.integers(6, 12)), tag=round_index * 8 + k,
                               scale=float(rng.uniform(0.02, 1.0)))
                  for k in range(int(rng.integers(1, 5)))]
        before = len(bench.blocks_out)
        for block in blocks:
            bench.send(block)
        if rng.random() < 0.4:
            for _ in range(int(rng.integers(1, 4000))):
                await bench.step()
                if not bench.queue and int(dut.busy.value) == 0:
                    break
            await bench.step(abort=True)
            bench.queue.clear()
            await FallingEdge(dut.clk)
            assert int(dut.busy.value) == 0
        else:
            await bench.run()
        done = bench.blocks_out[before:]
        assert len(done) <= len(blocks)
        for block, beats in zip(blocks, done):
            check_block(dut._log, block, beats, min_sqnr=None, exact=model_result(block))
        checked += len(done)
        dropped += len(blocks) - len(done)
        dut._log.info("round %d: rates %.1f/%.1f, %d blocks equal to the model, %d dropped by abort",
                      round_index, bench.in_rate, bench.out_rate, len(done), len(blocks) - len(done))
    dut._log.info("%d blocks checked, %d dropped", checked, dropped)
    assert checked > 10
