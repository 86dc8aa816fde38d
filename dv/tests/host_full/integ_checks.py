"""Ranging-integrity registers, counters and interrupt cause, shared by both builds"""

import random

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import host_env as env
from host_env import make_record, value_of

CAUSE_BITS = (1, 2, 4, 8)


def integ_map(full):
    """Writable mask and reset value of each integrity register in the build"""
    return {address: env.PLAIN[address] if full else env.INTEG_LITE[address]
            for address in env.INTEG_LITE}


def integ_config(dut):
    """Integrity fields that the registers drive, as the units see them"""
    det = env.det_fields(value_of(dut.cfg_det))
    fields = {name: det[name] for name in env.integ_fields(0, 0, 0, 0, 0)}
    fields["rtt_floor_en"] = value_of(dut.cfg_rtt_floor_en)
    fields["rtt_floor"] = value_of(dut.cfg_rtt_floor)
    return fields


def expected_config(values, full):
    fields = env.integ_fields(values[env.INTEG_CTRL], values[env.INTEG_LEAD],
                              values[env.INTEG_SPREAD], values[env.INTEG_PREPATH],
                              values[env.INTEG_PREPATH_K])
    fields["rtt_floor_en"] = values[env.INTEG_CTRL] >> 3 & 1 if full else 0
    fields["rtt_floor"] = values[env.INTEG_RTT_FLOOR] if full else 0
    return fields


async def check_registers(host, full):
    """Reset values, read-back through the masks, byte strobes and the fields driven"""
    dut = host.dut
    rng = random.Random(env.seed() + 11)
    registers = integ_map(full)

    # Check the reset values and what they drive
    values = {}
    for address, (_, reset) in registers.items():
        seen = await host.read32(address)
        assert seen == reset, f"{address:#06x} reads {seen:#x} after reset, expected {reset:#x}"
        values[address] = reset
    assert integ_config(dut) == expected_config(values, full), integ_config(dut)
    dut._log.info("integrity registers at their reset values")

    # Write random words and all ones, and read them back through the masks
    for pattern in [rng.getrandbits(32) for _ in range(6)] + [0xFFFFFFFF, 0]:
        for address, (mask, _) in registers.items():
            word = pattern ^ rng.getrandbits(32)
            assert await host.write(address, word) == env.OKAY, f"write {address:#06x}"
            values[address] = word & mask
        for address in registers:
            seen = await host.read32(address)
            assert seen == values[address], \
                f"{address:#06x} reads {seen:#x}, expected {values[address]:#x}"
        assert integ_config(dut) == expected_config(values, full), integ_config(dut)
    dut._log.info("integrity registers read back and drive their fields")

    # Byte strobes change only their own bytes
    for address, (mask, _) in registers.items():
        before = values[address]
        strobe = rng.choice((0x1, 0x2, 0x4, 0x8, 0x3, 0xC))
        word = rng.getrandbits(32)
        assert await host.write(address, word, strobe) == env.OKAY
        lanes = sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)
        values[address] = (before & ~lanes | word & lanes) & mask
        assert await host.read32(address) == values[address], f"{address:#06x} strobe {strobe:#x}"
    assert integ_config(dut) == expected_config(values, full)
    dut._log.info("byte strobes merge into the integrity registers")


class CountChecker:
    """Checks every host-kept record counter COUNT_LAG cycles after each acceptance: the count
    includes that record and every earlier one, and no record accepted after the check began"""

    def __init__(self, host, full):
        self.host = host
        self.full = full
        self.checked = 0
        self.task = cocotb.start_soon(self._run())

    def expected(self, upto):
        counts = {env.CNT_HOST_EXCHANGES: 0, env.CNT_HOST_SUMMARIES: 0}
        counts.update({index: 0 for index in env.INTEG_COUNTERS})
        for _, kind, record in self.host.acceptances[:upto]:
            if kind == env.REC_SUMMARY:
                counts[env.CNT_HOST_SUMMARIES] += 1
                continue
            counts[env.CNT_HOST_EXCHANGES] += 1
            for bit, index in enumerate(env.INTEG_COUNTERS):
                if env.causes_of(record) >> bit & 1:
                    counts[index] += 1
        if not self.full:
            counts[env.CNT_INTEG_RTT_FLOOR] = 0
        return counts

    async def _run(self):
        seen = len(self.host.acceptances)
        while True:
            await RisingEdge(self.host.dut.clk)
            while seen < len(self.host.acceptances):
                seen += 1
                cocotb.start_soon(self._check(seen))

    async def _check(self, upto):
        # The acceptance was seen just after the edge that ends its cycle, so a read executing
        # COUNT_LAG - 1 edges later must include it
        await ClockCycles(self.host.dut.clk, env.COUNT_LAG - 1)
        await ReadOnly()
        least = self.expected(upto)
        most = self.expected(len(self.host.acceptances))
        for index, count in least.items():
            seen = self.host.host_counter(index)
            assert count <= seen <= most[index], (
                f"counter {index} is {seen} {env.COUNT_LAG} cycles after record {upto}, "
                f"expected {count} to {most[index]}")
        self.checked += 1

    def stop(self):
        self.task.cancel()


async def send(host, records, summaries=(), drain=None):
    """Reserve space for the records and offer them together, so that they are accepted
    back to back, then let the reader take them"""
    total = len(records) + len(summaries)
    while total:
        await host.reserve(min(total, 30))
        total -= min(total, 30)
    for record in records:
        host.xrec.send(record)
    for record in summaries:
        host.srec.send(record)
    await host.wait_for(lambda: host.xrec.idle() and host.srec.idle(), what="records accepted")
    await ClockCycles(host.dut.clk, env.COUNT_LAG + 2)
    if drain is not None:
        await drain()


async def read_counts(host):
    return {index: await host.read32(env.COUNTER + 4 * index) for index in env.INTEG_COUNTERS}


async def check_counters(host, full, count=60, drain=None):
    """Each accepted exchange record adds one to the counter of every cause it carries"""
    dut = host.dut
    rng = random.Random(env.seed() + 12)
    host.xrec.max_gap = 0
    host.srec.max_gap = 0
    checker = CountChecker(host, full)
    assert await read_counts(host) == {index: 0 for index in env.INTEG_COUNTERS}

    # One record per cause alone, every pair, all four, and none
    token = 1
    directed = [1, 2, 4, 8, 3, 5, 9, 6, 10, 12, 15, 0, 7, 14]
    records = []
    for causes in directed:
        records.append(env.with_causes(make_record(env.REC_EXCHANGE, 3, token, rng), causes))
        token += 1
    await send(host, records, drain=drain)
    counts = await read_counts(host)
    expected = [sum(1 for causes in directed if causes >> bit & 1) for bit in range(4)]
    if not full:
        expected[3] = 0
    assert [counts[index] for index in env.INTEG_COUNTERS] == expected, counts
    dut._log.info("directed causes counted: %s", expected)

    # Random causes, with summaries carrying causes of their own in AP-full
    records = []
    summaries = []
    for _ in range(count):
        causes = rng.choice((0, 0, 15, rng.randrange(16)))
        records.append(env.with_causes(make_record(env.REC_EXCHANGE, rng.randrange(64), token, rng),
                                       causes))
        token = token % 255 + 1
        if full and rng.random() < 0.3:
            summary = make_record(env.REC_SUMMARY, rng.randrange(64), 0, rng)
            summaries.append(env.with_causes(summary, 0xF, env.SREC_INTEGRITY_LSB) | 0xF << 252)
    await send(host, records, summaries, drain)
    expected = checker.expected(len(host.acceptances))
    for index, value in expected.items():
        seen = await host.read32(env.COUNTER + 4 * index)
        assert seen == value, f"counter {index} reads {seen}, expected {value}"
    dut._log.info("%d records and %d summaries: counts %s, each checked %d cycles after its "
                  "acceptance (%d checks)", count, len(summaries),
                  [expected[index] for index in env.INTEG_COUNTERS], env.COUNT_LAG, checker.checked)
    assert checker.checked == len(host.acceptances)
    gaps = [b[0] - a[0] for a, b in zip(host.acceptances, host.acceptances[1:])]
    dut._log.info("closest acceptances %d cycles apart", min(gaps))
    checker.stop()


def exchange(rng, token, causes):
    """An exchange record of session 1 with the given causes"""
    return env.with_causes(make_record(env.REC_EXCHANGE, 1, token, rng), causes)


async def irq_integrity(host):
    status = await host.read32(env.IRQ_STATUS)
    return status >> 6 & 1


async def check_interrupt(host, full, drain=None):
    """INTEGRITY: set by every flagged record, masked, write-one-to-clear, not coalesced"""
    dut = host.dut
    rng = random.Random(env.seed() + 13)
    await host.write32(env.COAL_COUNT, 200)
    await host.write32(env.COAL_TIME, 0)
    await host.write32(env.IRQ_ENABLE, env.IRQ_INTEGRITY)

    # An unflagged record and a summary with causes leave the cause clear
    await send(host, [exchange(rng, 1, 0)], drain=drain)
    assert await irq_integrity(host) == 0 and value_of(dut.irq) == 0, "set by an unflagged record"
    if full:
        summary = make_record(env.REC_SUMMARY, 1, 0, rng)
        summary = env.with_causes(summary, 0xF, env.SREC_INTEGRITY_LSB) | 0xF << 252
        await send(host, [], [summary], drain)
        assert await irq_integrity(host) == 0 and value_of(dut.irq) == 0, "set by a summary"
        assert await host.read32(env.COUNTER + 4 * env.CNT_HOST_SUMMARIES) == 1
        assert await read_counts(host) == {index: 0 for index in env.INTEG_COUNTERS}
    dut._log.info("no cause from an unflagged record%s", " or a summary" if full else "")

    # A flagged record sets it at once, without waiting for the count
    await send(host, [exchange(rng, 2, 2)], drain=drain)
    assert await irq_integrity(host) == 1 and value_of(dut.irq) == 1
    assert await host.read32(env.IRQ_STATUS) & env.IRQ_RECORDS == 0, "records cause not coalesced"

    # The enable masks it, and the cause stays set
    await host.write32(env.IRQ_ENABLE, env.IRQ_ALL & ~env.IRQ_INTEGRITY)
    await RisingEdge(dut.clk)
    assert value_of(dut.irq) == 0, "irq high with the integrity enable clear"
    assert await irq_integrity(host) == 1
    await host.write32(env.IRQ_ENABLE, env.IRQ_INTEGRITY)
    await RisingEdge(dut.clk)
    assert value_of(dut.irq) == 1

    # Writing zero leaves it, writing one clears it
    await host.write32(env.IRQ_STATUS, env.IRQ_ALL & ~env.IRQ_INTEGRITY)
    assert await irq_integrity(host) == 1
    await host.write32(env.IRQ_STATUS, env.IRQ_INTEGRITY)
    await RisingEdge(dut.clk)
    assert value_of(dut.irq) == 0 and await irq_integrity(host) == 0
    dut._log.info("integrity cause masked by its enable and cleared by writing one")

    # Each flagged record sets it again, whatever its cause
    for causes in (1, 4, 8, 15):
        await send(host, [exchange(rng, 3 + causes, 0)], drain=drain)
        assert await irq_integrity(host) == 0
        await send(host, [exchange(rng, 4 + causes, causes)], drain=drain)
        assert await irq_integrity(host) == 1 and value_of(dut.irq) == 1, f"causes {causes:#x}"
        await host.write32(env.IRQ_STATUS, env.IRQ_INTEGRITY)
    assert await host.read32(env.IRQ_STATUS) & env.IRQ_RECORDS == 0
    dut._log.info("set again by the next flagged record of each cause")

    # Reset clears the cause and the counters
    await send(host, [exchange(rng, 40, 15)], drain=drain)
    assert await irq_integrity(host) == 1
    before = await read_counts(host)
    assert all(before[index] for index in env.INTEG_COUNTERS[:3])
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 1)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)
    assert await host.read32(env.IRQ_STATUS) == 0
    assert await read_counts(host) == {index: 0 for index in env.INTEG_COUNTERS}
    dut._log.info("reset cleared the cause and the counters %s", before)
