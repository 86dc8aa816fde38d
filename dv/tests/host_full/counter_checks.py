"""Counter file checks: read latency, pending counts, the sweep, the drop cause and saturation"""

import random

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import host_env as env
from host_env import counter_tile, value_of


def counters_of(dut):
    return dut.u_host.u_regs.u_counters


def address(index):
    return env.COUNTER + 4 * index


def event_vector(counts):
    """The unit_events value that pulses each counter the given number of times in one cycle"""
    vector = 0
    for index, count in counts.items():
        for bit in env.UNIT_EVENT_BITS[index][:count]:
            vector |= 1 << bit
    return vector


def fastest_events(cycle):
    """The unit_events value of one cycle with every unit source at its fastest"""
    return event_vector({index: len(bits) for index, bits in env.UNIT_EVENT_BITS.items()
                         if cycle % env.EVENT_PERIOD.get(index, 1) == 0})


async def drive_fastest(dut, cycles):
    for cycle in range(cycles):
        dut.unit_events.value = fastest_events(cycle)
        await RisingEdge(dut.clk)
    dut.unit_events.value = 0


class Monitor:
    """Per cycle: the unit events driven, and the counter reads that execute at the file"""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.pulses = []
        self.reads = []
        self.most_pending = [0] * 30
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        counters = counters_of(self.dut)
        while True:
            await ReadOnly()
            self.pulses.append(value_of(self.dut.unit_events))
            pending = value_of(counters.pending)
            for row in range(30):
                self.most_pending[row] = max(self.most_pending[row], pending >> (8 * row) & 0xFF)
            if value_of(counters.rd_file):
                self.reads.append((self.cycle, value_of(counters.rd_index)))
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    def pulsed(self, index, upto):
        """Pulses of a counter in cycles 0 to upto"""
        bits = env.UNIT_EVENT_BITS[index]
        if upto < 0:
            return 0
        return sum(sum(vector >> bit & 1 for bit in bits) for vector in self.pulses[:upto + 1])

    def stop(self):
        self.task.cancel()


async def preload(host, index, value):
    """Write a counter's row through the register file model, while no event is pending"""
    await RisingEdge(host.dut.clk)
    counter_tile(host.dut).mem[env.counter_row(index)].value = value
    await RisingEdge(host.dut.clk)


async def wait_pointer_past(host, index):
    """Wait until the service has just stepped the counter's row, so that events sent at once
    land in one pending count"""
    counters = counters_of(host.dut)
    row = env.counter_row(index)
    for _ in range(200):
        await RisingEdge(host.dut.clk)
        await ReadOnly()
        if value_of(counters.step) and value_of(counters.pointer_q) == row:
            await RisingEdge(host.dut.clk)
            return
    raise AssertionError(f"service never stepped row {row}")


async def check_fastest_back_to_back(host, cycles=600):
    """Every unit counter pulsed at its fastest while counter reads run back to back: each read
    includes every event at least COUNT_LAG cycles old and none that has not happened"""
    dut = host.dut
    rng = random.Random(env.seed() + 21)
    monitor = Monitor(dut)
    indices = [rng.choice(env.UNIT_COUNTERS) for _ in range(cycles // 3)]
    reads = [cocotb.start_soon(host.read(address(index))) for index in indices]
    await drive_fastest(dut, cycles)
    values = [await read for read in reads]
    await ClockCycles(dut.clk, 4)
    monitor.stop()
    assert len(monitor.reads) == len(indices), \
        f"{len(monitor.reads)} counter reads reached the file, {len(indices)} were sent"
    for (cycle, index), (value, resp), wanted in zip(monitor.reads, values, indices):
        assert index == wanted and resp == env.OKAY
        least = monitor.pulsed(index, cycle - env.COUNT_LAG + 1)
        most = monitor.pulsed(index, cycle - 1)
        assert least <= value <= most, (f"counter {index} read {value} in cycle {cycle}, "
                                        f"expected {least} to {most}")
    # Report the oldest event a read left out, against the bound
    worst = 0
    for (cycle, index), (value, _) in zip(monitor.reads, values):
        lag = 1
        while monitor.pulsed(index, cycle - lag) > value:
            lag += 1
        worst = max(worst, lag)
    dut._log.info("oldest pulse left out of a read: %d cycles before it, bound %d", worst - 1,
                  env.COUNT_LAG - 1)
    dut._log.info("most pending per row: %s", monitor.most_pending)
    spacing = [b[0] - a[0] for a, b in zip(monitor.reads, monitor.reads[1:])]
    assert min(spacing) == 3, f"counter reads never ran back to back: closest {min(spacing)}"
    dut._log.info("%d counter reads, %d of them back to back, each within its bound",
                  len(indices), spacing.count(3))

    # Every event is in the file once the traffic stops
    await ClockCycles(dut.clk, env.COUNT_LAG)
    for index in env.UNIT_COUNTERS:
        expected = monitor.pulsed(index, len(monitor.pulses))
        assert await host.read32(address(index)) == expected, f"counter {index}"
    dut._log.info("all unit counters exact after %d cycles of events", cycles)


async def check_read_in_sweep(host):
    """A read during the sweep answers zero for a row not yet cleared, and an event in the
    first cycle after reset is counted"""
    dut = host.dut
    await host.send_events({5: 20, 11: 10})
    await ClockCycles(dut.clk, env.COUNT_LAG)
    assert await host.read32(address(5)) == 20
    assert await host.read32(address(11)) == 10
    await ClockCycles(dut.clk, 2)

    # A counter read and events presented for the first cycle after reset
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    dut.s_axil_araddr.value = address(5)
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    dut.unit_events.value = event_vector({5: 1, 11: 2})
    dut.rst_n.value = 1
    monitor = Monitor(dut)
    await RisingEdge(dut.clk)
    dut.unit_events.value = 0
    dut.s_axil_arvalid.value = 0
    await host.wait_for(lambda: value_of(dut.s_axil_rvalid), limit=10, what="read data")
    assert value_of(dut.s_axil_rdata) == 0, "read in the sweep did not answer zero"
    assert not monitor.reads, "a read in the sweep reached the file"
    assert str(counter_tile(dut).mem[env.counter_row(5)].value)[-32:] != "0" * 32, \
        "row already cleared, the read did not test an uncleared row"
    await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 2)
    host.axil.read_if.r_channel.clear()

    # From cycle COUNT_FIRST_CYCLE every read includes the events of the sweep
    while monitor.cycle < env.COUNT_FIRST_CYCLE:
        await RisingEdge(dut.clk)
    assert await host.read32(address(5)) == 1, "event of the first cycle after reset lost"
    assert await host.read32(address(11)) == 2
    monitor.stop()
    dut._log.info("read in the sweep answered zero, first-cycle events counted")


async def check_reset_mid_count(host):
    """Reset while every counter takes events and the service is busy, then every source at its
    fastest from the first cycle after reset under back-to-back reads: only the events after
    reset are counted, and no pending count overflows in the sweep"""
    dut = host.dut
    rng = random.Random(env.seed() + 22)
    await drive_fastest(dut, 137)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 1)
    dut.rst_n.value = 1
    monitor = Monitor(dut)
    indices = [rng.choice(env.COUNTER_INDICES) for _ in range(40)]
    reads = [cocotb.start_soon(host.read(address(index))) for index in indices]
    await drive_fastest(dut, 120)
    for read in reads:
        await read
    await ClockCycles(dut.clk, env.COUNT_LAG)
    for index in env.UNIT_COUNTERS:
        expected = monitor.pulsed(index, len(monitor.pulses))
        assert await host.read32(address(index)) == expected, f"counter {index} after reset"
    for index in env.COUNTER_INDICES:
        if index not in env.UNIT_COUNTERS:
            assert await host.read32(address(index)) == 0, f"counter {index} after reset"
    monitor.stop()
    dut._log.info("reset in mid-count: only the events after reset counted, most pending %s",
                  monitor.most_pending)


async def drop_cause_after(host, index, start, thresh, events):
    """Preload a drop counter, send events that land in one pending count, and return whether
    the drop cause was set and the counter's value"""
    dut = host.dut
    await host.write32(env.DROP_THRESH, thresh)
    await host.write32(env.IRQ_STATUS, env.IRQ_DROP)
    await preload(host, index, start)
    await wait_pointer_past(host, index)
    await host.send_events({index: events})
    await ClockCycles(dut.clk, env.COUNT_LAG + 1)
    status = await host.read32(env.IRQ_STATUS)
    return bool(status & env.IRQ_DROP), await host.read32(address(index))


async def check_drop_cause(host):
    """The drop cause at the write: crossing from below, at the wrap, and not otherwise"""
    dut = host.dut
    await host.write32(env.IRQ_ENABLE, env.IRQ_DROP)
    cases = [
        # start, threshold, events, set
        (3, 5, 2, True),                         # reaches it from below
        (3, 5, 1, False),                        # stays below
        (5, 5, 3, False),                        # already at it
        (3, 0, 9, False),                        # threshold 0 is off
        (0xFFFF_FFFF, 1, 2, True),               # wraps past it and lands above
        (0xFFFF_FFFF, 2, 2, False),              # wraps, old above, new below
        (0xFFFF_FFFD, 0xFFFF_FFFE, 5, True),     # passes it, then wraps below it
        (0xFFFF_FFF0, 0xFFFF_FFF0, 20, False),   # from at it, wraps and stays below it
    ]
    for number, (start, thresh, events, wanted) in enumerate(cases):
        index = number % env.CNT_DROP_NUM
        cause, value = await drop_cause_after(host, index, start, thresh, events)
        assert value == (start + events) & 0xFFFF_FFFF, f"case {number}: counter {value:#x}"
        assert cause == wanted, (f"case {number}: start {start:#x}, threshold {thresh:#x}, "
                                 f"{events} events: cause {cause}")
    await host.write32(env.IRQ_STATUS, env.IRQ_DROP)
    dut._log.info("drop cause checked in %d cases at the threshold and the wrap", len(cases))


async def check_match_saturation(host):
    """The matcher's rows stop at 65,535, the others go on"""
    dut = host.dut
    other = env.CNT_INGEST_MARK_LOST
    for index in range(env.CNT_MATCH_FIRST, env.CNT_MATCH_LAST + 1):
        await preload(host, index, env.MATCH_COUNT_MAX - 6)
    await preload(host, other, env.MATCH_COUNT_MAX - 6)
    counts = {index: 4 + index - env.CNT_MATCH_FIRST
              for index in range(env.CNT_MATCH_FIRST, env.CNT_MATCH_LAST + 1)}
    counts[other] = 20
    await host.send_events(counts)
    await ClockCycles(dut.clk, env.COUNT_LAG)
    for index, count in counts.items():
        limit = env.MATCH_COUNT_MAX if index != other else 0xFFFF_FFFF
        expected = min(env.MATCH_COUNT_MAX - 6 + count, limit)
        assert await host.read32(address(index)) == expected, f"counter {index}"
    await host.send_events({index: 3 for index in counts})
    await ClockCycles(dut.clk, env.COUNT_LAG)
    for index in range(env.CNT_MATCH_FIRST, env.CNT_MATCH_LAST + 1):
        assert await host.read32(address(index)) == env.MATCH_COUNT_MAX, f"counter {index}"
    assert await host.read32(address(other)) == env.MATCH_COUNT_MAX - 6 + 23
    dut._log.info("matcher rows saturate at 65,535, row %d counts on", other)
