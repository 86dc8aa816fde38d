"""Random reads and writes through the RAM wrappers at several shapes."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

UNKNOWN = object()

SHAPES = {
    "flop": (64, 16),
    "tile": (2048, 24),
    "wide": (512, 64),
    "context": (256, 224),
    "narrow": (256, 18),
}


@cocotb.test()
async def ram_random(dut):
    """Every wrapper returns the last word written and holds it between reads."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    rng = random.Random(7)
    mems = {name: {} for name in SHAPES}
    regfile = {}
    small = {}
    held = {name: None for name in SHAPES}
    held_regfile = None
    held_small = None
    dut.en.value = 0
    dut.we.value = 0
    dut.re.value = 0
    checks = 0
    for cycle in range(6000):
        await FallingEdge(dut.clk)
        for name in SHAPES:
            if held[name] is not None:
                seen = int(getattr(dut, f"{name}_rdata").value)
                assert seen == held[name], f"{name}: read {seen:#x}, expected {held[name]:#x} at cycle {cycle}"
                checks += 1
        for name, held_word in (("regfile", held_regfile), ("small_regfile", held_small)):
            value = getattr(dut, f"{name}_rdata").value
            if held_word is UNKNOWN:
                # Undefined: unknown on a four-state simulator, any value on a two-state one
                continue
            if held_word is not None:
                assert int(value) == held_word, f"{name}: read {int(value):#x}, expected {held_word:#x}"
        en = rng.random() < 0.8
        we = rng.random() < (0.7 if cycle < 2500 else 0.3)
        addr = rng.getrandbits(11)
        data = rng.getrandbits(224)
        re = rng.random() < 0.5
        raddr = rng.getrandbits(8)
        dut.en.value = int(en)
        dut.we.value = int(we)
        dut.addr.value = addr
        dut.wdata.value = data
        dut.re.value = int(re)
        dut.raddr.value = raddr
        for name, (depth, width) in SHAPES.items():
            index = addr % depth
            word = data & ((1 << width) - 1)
            if en and not we and index in mems[name]:
                held[name] = mems[name][index]
            elif en and not we:
                held[name] = None
            if en and we:
                mems[name][index] = word
        # A register file read of the word written in the same cycle is unknown
        if re:
            held_regfile = UNKNOWN if en and we and addr % 256 == raddr else regfile.get(raddr)
            held_small = UNKNOWN if en and we and addr % 32 == raddr % 32 else small.get(raddr % 32)
        if en and we:
            regfile[addr % 256] = data & ((1 << 40) - 1)
            small[addr % 32] = data & ((1 << 36) - 1)
    dut._log.info("%d read checks passed", checks)
    assert checks > 10000
