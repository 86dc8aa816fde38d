"""Sequential divider and multiplier."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

MASK48 = (1 << 48) - 1


def to_signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def divide(a, b, is_signed):
    """Quotient truncated toward zero, remainder with the dividend's sign."""
    if b == 0:
        return MASK48, None
    if is_signed:
        sa, sb = to_signed(a, 48), to_signed(b, 32)
        quotient = abs(sa) // abs(sb)
        remainder = abs(sa) % abs(sb)
        if (sa < 0) != (sb < 0):
            quotient = -quotient
        if sa < 0:
            remainder = -remainder
        return quotient & MASK48, remainder & 0xFFFFFFFF
    return (a // b) & MASK48, a % b


async def reset(dut):
    for name in ("div_valid", "mul_valid", "div_signed", "mul_signed"):
        getattr(dut, name).value = 0
    for name in ("div_a", "div_b", "mul_a", "mul_b"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1


async def divider_client(dut, port, rng, count, results, cases=None):
    for index in range(count if cases is None else len(cases)):
        if cases is not None:
            a, b, is_signed = cases[index]
        else:
            is_signed = rng.random() < 0.5
            a = rng.getrandbits(rng.choice([8, 20, 48]))
            b = rng.getrandbits(rng.choice([4, 16, 32])) if rng.random() > 0.05 else 0
        await FallingEdge(dut.clk)
        getattr(dut, f"{port}_valid").value = 1
        getattr(dut, f"{port}_signed").value = int(is_signed)
        getattr(dut, f"{port}_a").value = a
        getattr(dut, f"{port}_b").value = b
        while True:
            await ReadOnly()
            accepted = int(getattr(dut, f"{port}_ready").value)
            await FallingEdge(dut.clk)
            if accepted:
                break
        getattr(dut, f"{port}_valid").value = 0
        while not int(getattr(dut, f"{port}_rsp").value):
            await FallingEdge(dut.clk)
        quotient = int(getattr(dut, f"{port}_q").value)
        remainder = int(getattr(dut, f"{port}_r").value) & 0xFFFFFFFF
        want_q, want_r = divide(a, b, is_signed)
        assert quotient == want_q, f"{port}: {a:#x}/{b:#x} signed={is_signed} gave {quotient:#x}, want {want_q:#x}"
        if want_r is not None:
            assert remainder == want_r, f"{port}: remainder {remainder:#x}, want {want_r:#x}"
        results[port] += 1


@cocotb.test()
async def divider_random(dut):
    """Signed and unsigned quotients and remainders, some by zero, against Python integers."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await reset(dut)
    results = {"div": 0}
    await divider_client(dut, "div", random.Random(1), 300, results)
    dut._log.info("%d divisions checked", results["div"])


@cocotb.test()
async def divider_signed_edges(dut):
    """Signed operands at the edges: most negative, -1, and low halves of zero."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await reset(dut)
    cases = []
    for a in (-(1 << 24), -(1 << 47), -(3 << 30), -1, (1 << 47) - 1, -(1 << 24) - 1):
        for b in (-(1 << 16), -(1 << 31), -(5 << 16), -1, 7, (1 << 31) - 1):
            cases.append((a & MASK48, b & 0xFFFFFFFF, True))
    results = {"div": 0}
    await divider_client(dut, "div", None, 0, results, cases)
    dut._log.info("%d signed edge divisions checked", results["div"])


@cocotb.test()
async def multiplier_random(dut):
    """Signed and unsigned products against Python integers."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await reset(dut)
    rng = random.Random(3)
    full_a = (1 << 48) - 1
    full_b = (1 << 32) - 1
    edges = [
        (full_a, full_b, False),
        (full_a, full_b, True),
        (1 << 47, 1 << 31, True),
        (1 << 47, full_b, True),
        (full_a, 1, False),
        ((1 << 24) - 1, full_b, False),
        (full_a >> 1, full_b >> 1, True),
        (0, full_b, True),
    ]
    cases = edges + [
        (rng.getrandbits(48), rng.getrandbits(32), rng.random() < 0.5) for _ in range(300)
    ]
    for a, b, is_signed in cases:
        await FallingEdge(dut.clk)
        dut.mul_valid.value = 1
        dut.mul_signed.value = int(is_signed)
        dut.mul_a.value = a
        dut.mul_b.value = b
        await FallingEdge(dut.clk)
        dut.mul_valid.value = 0
        while not int(dut.mul_rsp.value):
            await FallingEdge(dut.clk)
        product = (int(dut.mul_hi.value) << 48) | int(dut.mul_lo.value)
        if is_signed:
            want = (to_signed(a, 48) * to_signed(b, 32)) & ((1 << 96) - 1)
        else:
            want = a * b
        assert product == want, f"{a:#x}*{b:#x} signed={is_signed}: {product:#x}, want {want:#x}"
    dut._log.info("%d products checked, %d of them edge operands", len(cases), len(edges))
