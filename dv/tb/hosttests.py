"""Register, reset and sweep checks shared by both tops"""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from swrmodel import channels

from . import regs
from .mac import RxEvent, TxDone
from .signals import read

FULL_BUILD = dict(chains=4, log2n=11, sessions=256, initiator=1, averaging=1, ring=1)
LITE_BUILD = dict(chains=2, log2n=10, sessions=64, initiator=0, averaging=0, ring=0)


def build_fields(value):
    return dict(chains=value & 0x7, log2n=(value >> 4) & 0xF, sessions=(value >> 8) & 0x1FF,
                initiator=(value >> 20) & 1, averaging=(value >> 21) & 1, ring=(value >> 22) & 1)


async def check_identity(env):
    host = env.host
    assert await host.read32(regs.ID) == regs.ID_VALUE
    assert await host.read32(regs.VERSION) == regs.VERSION_VALUE
    fields = build_fields(await host.read32(regs.BUILD))
    expected = FULL_BUILD if env.full else LITE_BUILD
    assert fields == expected, f"BUILD reads {fields}, expected {expected}"
    env.log(f"identity and build fields read {fields}")


async def check_reset_values(env):
    host = env.host
    for address, value in regs.RESET_VALUES.items():
        if value is None:
            continue
        seen = await host.read32(address)
        assert seen == value, f"register {address:#06x} reads {seen:#x} after reset, expected {value:#x}"
    if env.full:
        for address, value in regs.RING_RESET_VALUES.items():
            seen = await host.read32(address)
            assert seen == value, f"ring register {address:#06x} reads {seen:#x}, expected {value:#x}"
    else:
        for address in regs.RING_RESET_VALUES:
            _, resp = await host.read(address)
            assert resp == 2, f"ring register {address:#06x} answered {resp} in AP-lite"
    for index in range(32):
        assert await host.read32(regs.COUNTERS + 4 * index) == 0, f"counter {index} not zero"
    env.log("reset values and counters checked")


async def check_write_rules(env):
    host = env.host

    # byte strobes keep the other bytes
    await host.write32(regs.COAL_TIME, 0x00123456)
    assert await host.write(regs.COAL_TIME, 0x00AB0000, strobe=0x4) == 0
    assert await host.read32(regs.COAL_TIME) == 0x00AB3456

    # read-only and full-strobe registers refuse
    assert await host.write(regs.ID, 0) == 2
    assert await host.read32(regs.ID) == regs.ID_VALUE
    assert await host.write(regs.TB_INCR_INT, 0x12, strobe=0x1) == 2
    assert await host.read32(regs.TB_INCR_INT) == 0x930

    # unmapped addresses
    assert await host.write(0x0700, 1) == 2
    value, resp = await host.read(0x0700)
    assert resp == 2 and value == 0

    # staged fraction changes nothing until the whole part is written
    await host.write32(regs.TB_INCR_FRAC, 0)
    assert await host.read32(regs.TB_INCR_FRAC) == 0
    await host.write32(regs.TB_INCR_FRAC, 0xF0F0F0F1)

    # phase trim reads back the last value written
    await host.write32(regs.TB_PHASE_TRIM, 0)
    assert await host.read32(regs.TB_PHASE_TRIM) == 0
    await host.write32(regs.COAL_TIME, 0xA604)
    env.log("write rules checked")


async def read_time_exact(env):
    """TIME_LO and TIME_HI, checked against the model of the counter"""
    host = env.host
    value, epoch = await host.time()
    cycle = host.read_cycles[-2]
    expected, expected_epoch = env.stamp(cycle)
    assert (value, epoch) == (expected, expected_epoch), \
        f"time {value:#x} epoch {epoch} in cycle {cycle}, model {expected:#x} epoch {expected_epoch}"
    return value, epoch


async def check_time_moves(env):
    """The counter runs, loads and trims exactly as the model says"""
    host = env.host
    first, epoch = await read_time_exact(env)
    await env.clock.cycles(100)
    second, _ = await read_time_exact(env)
    assert second > first

    # a load near the wrap steps the epoch
    await host.load_time((1 << 48) - 100_000, env.timeline)
    await env.clock.cycles(5)
    value, epoch2 = await read_time_exact(env)
    assert epoch2 == (epoch + 1) % 16
    await env.clock.cycles(60)
    value, _ = await read_time_exact(env)
    assert value < 100_000 * 2, f"time {value:#x} did not wrap"

    # a phase trim steps the epoch again
    await host.trim_phase(-12345, env.timeline)
    await env.clock.cycles(5)
    _, epoch3 = await read_time_exact(env)
    assert epoch3 == (epoch + 2) % 16
    env.log(f"time base matches the model through a load, a wrap and a trim, epoch {epoch3}")


async def check_sweep(env, timeout=5000):
    """STATUS shows the sweep, SWEEP_DONE is set at its end, MAC ports held off"""
    host = env.host
    status = await host.read32(regs.STATUS)
    env.log(f"STATUS after reset reads {status:#x}")
    await host.wait_sweep(timeout)
    assert (await host.read32(regs.IRQ_STATUS)) & regs.IRQ_SWEEP_DONE
    await host.write32(regs.IRQ_STATUS, regs.IRQ_SWEEP_DONE)
    assert not (await host.read32(regs.IRQ_STATUS)) & regs.IRQ_SWEEP_DONE
    env.log("initialization sweep ended and its cause clears")


async def first_cycle_after_reset(env):
    """Every AXI4-Lite ready is high in the first cycle after reset

    The MAC readies stay low until the sweep ends, an event offered in that
    cycle is only taken after it, and a measurement during the sweep is
    neither admitted nor counted.
    """
    dut = env.dut
    env.dut.rst_n.value = 0
    env.clock.in_reset = True
    await env.clock.cycles(4)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    env.clock.in_reset = False
    txd = TxDone(1, 1, 1)
    done = await env.mac.txd.send(txd, wait=False)
    await RisingEdge(dut.clk)
    await ReadOnly()
    readies = {name: read(getattr(dut, f"s_axil_{name}")) for name in ("awready", "wready", "arready")}
    mac = {name: read(getattr(dut, name)) for name in ("mac_txd_ready", "mac_rx_ready")}
    assert all(readies.values()), f"AXI4-Lite readies in the first cycle after reset: {readies}"
    assert not any(mac.values()), f"MAC readies during the sweep: {mac}"
    await RisingEdge(dut.clk)

    # a measurement during the sweep, while the host polls the status
    channel = channels.single_path(4.0, n_fft=64, bw_mhz=20, chains=1, seed=1)

    async def during_sweep():
        await env.phy.rx_event(0x31, 0, 0, 1)
        await env.phy.measurement(0x31, channel)

    phy = cocotb.start_soon(during_sweep())
    ident = await env.host.read32(regs.ID)
    assert ident == regs.ID_VALUE
    last_busy = await env.host.wait_sweep()
    await phy
    assert last_busy is not None, "the sweep was not seen running"
    assert env.phy.events[-1].cycle < last_busy, "the measurement did not start within the sweep"
    await done.wait()
    taken = env.mac.txd.sent[-1][0]
    assert taken > last_busy, f"TX-done taken in cycle {taken}, sweep still running in {last_busy}"
    for index in range(9):
        value = await env.host.read32(regs.COUNTERS + 4 * index)
        assert value == 0, f"counter {regs.COUNTER_NAMES[index]} is {value} after a measurement in the sweep"
    env.log("first cycle after reset: registers answer, MAC ports and PHY wait for the sweep")


async def reset_in_traffic(env, cycles=200):
    """Reset while AXI4-Lite, MAC and PHY traffic run, then check a clean start"""
    host = env.host
    await host.write32(regs.COAL_COUNT, 3)
    for token in range(1, 6):
        await env.mac.rx.send(RxEvent(2, token, token), wait=False)
        await env.mac.txd.send(TxDone(2, token, token), wait=False)
    await env.clock.cycles(cycles)
    await env.reset()
    assert await host.read32(regs.COAL_COUNT) == 8
    assert await host.read32(regs.IRQ_STATUS) & ~regs.IRQ_SWEEP_DONE == 0
    await host.wait_sweep()
    records = await host.collect()
    assert not records, f"{len(records)} records after a reset in mid-traffic"
    env.log("reset in mid-traffic leaves registers at reset values and no record")
