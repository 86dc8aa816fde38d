"""Random traffic through the flop FIFO and both forms of the RAM-backed FIFO."""
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge


async def reset(dut):
    dut.rst_n.value = 0
    dut.flush.value = 0
    dut.in_valid.value = 0
    dut.in_data.value = 0
    dut.out_ready.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1


async def run_traffic(dut, models, cycles, in_rate, out_rate, flush_rate, seed):
    rng = random.Random(seed)
    counts = {name: 0 for name in models}
    high = {name: 0 for name in models}
    for cycle in range(cycles):
        await FallingEdge(dut.clk)
        flush = rng.random() < flush_rate
        in_valid = rng.random() < in_rate
        out_ready = rng.random() < out_rate
        data = rng.getrandbits(16)
        for name in models:
            model = models[name]
            in_ready = int(getattr(dut, f"{name}_in_ready").value)
            out_valid = int(getattr(dut, f"{name}_out_valid").value)
            level = int(getattr(dut, f"{name}_level").value)
            assert level == len(model), f"{name} level {level}, model {len(model)} at cycle {cycle}"
            high[name] = max(high[name], level)
            if name == "flop":
                assert out_valid == (len(model) > 0), f"flop valid {out_valid} with {len(model)} held"
            if flush:
                model.clear()
                continue
            if out_valid and out_ready:
                seen = int(getattr(dut, f"{name}_out_data").value)
                expected = model.popleft()
                assert seen == expected, f"{name} popped {seen:#x}, expected {expected:#x}"
                counts[name] += 1
            if in_valid and in_ready:
                model.append(data)
        dut.flush.value = int(flush)
        dut.in_valid.value = int(in_valid)
        dut.in_data.value = data
        dut.out_ready.value = int(out_ready)
    dut._log.info("popped %s, high-water %s", counts, high)
    return counts


@cocotb.test()
async def fifo_random(dut):
    """Random push and pop rates with occasional flush."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await reset(dut)
    models = {"flop": deque(), "ram": deque(), "held": deque()}
    for index, (in_rate, out_rate) in enumerate([(0.5, 0.5), (0.9, 0.3), (0.3, 0.9), (1.0, 1.0)]):
        dut._log.info("phase %d: push rate %.1f, pop rate %.1f", index, in_rate, out_rate)
        await run_traffic(dut, models, 3000, in_rate, out_rate, 0.002, 100 + index)


async def full_rate(dut, name):
    """Fill 40 entries, then push and pop one entry a cycle for 2000 cycles"""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await reset(dut)
    dut.out_ready.value = 0
    for value in range(40):
        await FallingEdge(dut.clk)
        dut.in_valid.value = 1
        dut.in_data.value = value
    await FallingEdge(dut.clk)
    dut.out_ready.value = 1
    stalls = 0
    popped = []
    value = 40
    for _ in range(2000):
        dut.in_valid.value = 1
        dut.in_data.value = value & 0xFFFF
        await RisingEdge(dut.clk)
        if int(getattr(dut, f"{name}_in_ready").value):
            value += 1
        else:
            stalls += 1
        if int(getattr(dut, f"{name}_out_valid").value):
            popped.append(int(getattr(dut, f"{name}_out_data").value))
        await FallingEdge(dut.clk)
    assert popped == list(range(len(popped))), f"{name} FIFO reordered data"
    dut._log.info("%s: pushed %d, popped %d, input stalls %d", name, value, len(popped), stalls)
    assert stalls == 0, f"{name} FIFO refused {stalls} pushes at one per cycle"


@cocotb.test()
async def fifo_full_rate(dut):
    """The RAM-backed FIFO sustains one push and one pop per cycle."""
    await full_rate(dut, "ram")


@cocotb.test()
async def fifo_held_full_rate(dut):
    """The held-head RAM-backed FIFO sustains one push and one pop per cycle."""
    await full_rate(dut, "held")
