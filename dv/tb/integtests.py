"""Ranging-integrity checks at the top level"""

from dataclasses import dataclass

import numpy as np

from swrmodel import channels
from swrmodel import exchange as ex
from swrmodel import integrity as integ

from . import regs
from .exchtests import check_summary, run_initiator, run_responders
from .signals import read


def copy_channel(direct, copies, chains, n_fft, bw_mhz, seed, only_chain=None, snr_db=30.0):
    """A direct path and weaker copies of the frame at (offset in samples, level in dB)

    With only_chain set, the copies reach that chain alone.
    """
    rng = np.random.default_rng(seed)
    paths = []
    for chain in range(chains):
        phases = rng.uniform(0.0, 2 * np.pi, 1 + len(copies))
        found = [channels.Path(direct, complex(np.exp(1j * phases[0])))]
        if only_chain is None or chain == only_chain:
            for (offset, level_db), phase in zip(copies, phases[1:]):
                gain = 10 ** (level_db / 20) * np.exp(1j * phase)
                found.append(channels.Path(direct + offset, complex(gain)))
        paths.append(found)
    return channels.make_channel(paths, n_fft=n_fft, bw_mhz=bw_mhz,
                                 bins=channels.default_tones(n_fft), snr_db=snr_db, rng=rng)


@dataclass
class Case:
    """A channel made to trip one check, at one transform size and bandwidth"""

    name: str
    cause: int
    log2n: int
    bw: int
    taper: int
    direct: float
    copies: tuple
    only_chain: int = None
    seeds: tuple = (11, 12)  # channel seed of each exchange
    toff: int = 0
    thresholds: integ.Thresholds = None

    def channel(self, index, chains):
        seed = self.seeds[index % len(self.seeds)]
        return copy_channel(self.direct + 0.13 * (seed % 7), self.copies, chains,
                            1 << self.log2n, 20 << self.bw, seed, self.only_chain)


# A replayed copy 32 samples ahead of the direct path, on every chain: a lead of 32 against 24
LEAD = Case("lead", integ.LEAD, 10, 2, 160, 36.0, ((-32, -5.0),))

# An early path on chain 0 alone, 16 samples (400 ns at 40 MHz) ahead: spread above
# 250,000 ps while the lead stays under 24 samples
SPREAD = Case("spread", integ.SPREAD, 9, 1, 80, 30.0, ((-16, -4.0),), only_chain=0)

# Energy 22 dB under the direct path, 20 samples ahead, in the middle of block 1 while
# the guard ends in block 2: above 128 x the floor, under the detector's threshold
PREPATH = Case("prepath", integ.PREPATH, 10, 2, 160, 44.0, ((-20, -22.0),))

# Wrapped to the end of the CIR: at 64 points with a span and guard programmed for the
# size, and at 2048 points with the defaults, which read blocks 63 and 62
PREPATH_64 = Case("prepath, 64 points", integ.PREPATH, 6, 0, 8, 5.3, ((-12, -11.0),),
                  seeds=(2, 13), toff=300,
                  thresholds=integ.Thresholds(prepath_span=16, prepath_guard=8))
PREPATH_2048 = Case("prepath, 2048 points", integ.PREPATH, 11, 3, 320, 24.0, ((-44, -22.0),))

FLOOR_PS = 20000
FLOOR_RTTS = (150_000, 12_000, -400, 90_000, 300_000)


def chains_of(env):
    return 4 if env.full else 2


class Tally:
    """Exchange records of a test and the counters they must give"""

    def __init__(self):
        self.host = integ.HostCounters()

    def add(self, records):
        for record in records:
            if isinstance(record, ex.Record):
                self.host.accept(record.integrity)

    def add_flagged(self, flagged):
        """Entries of Host.flagged, whose exchange records the scoreboard has matched"""
        for rtype, _, _, bits in flagged:
            if rtype == ex.REC["REC_EXCHANGE"]:
                self.host.accept(bits)

    async def check(self, env):
        seen = [await env.host.counter(name) for name in regs.INTEG_COUNTERS]
        env.log(f"integrity counters {dict(zip(regs.INTEG_COUNTERS, seen))}")
        assert seen == self.host.counts, \
            f"integrity counters read {seen}, expected {self.host.counts} from the records"


async def run_case(env, case, session, exchanges, first_tag, thresholds=None, expect=None):
    """Exchanges of one case, each record checked against the model

    Every measurement must be valid in the model and carry exactly the cause
    expected (the case's own, or none with its enable clear). Returns the
    records.
    """
    chains = chains_of(env)
    results = []
    thresholds = thresholds or case.thresholds

    def channel_for(request):
        return case.channel(request.token - 1, chains)

    def observe(channel, rx_event, result):
        results.append(result)

    # thresholds that an earlier case of the test wrote are put back to their defaults
    def adjust(config):
        config.integrity = thresholds
        if thresholds is None and getattr(env, "integrity_written", False):
            config.integrity = integ.Thresholds()

    env.log(f"{case.name}: {exchanges} exchanges, {1 << case.log2n} points at "
            f"{20 << case.bw} MHz, thresholds {thresholds or 'at reset'}")
    peer, records = await run_responders(
        env, [session], exchanges=exchanges, log2n=case.log2n, bw=case.bw, chains=chains,
        channel_for=channel_for, taper=case.taper, limit=1500000, collect_every=2000,
        toff=(case.toff, case.toff + 1), observe=observe, adjust=adjust, first_tag=first_tag)
    peer.stop()
    env.integrity_written = getattr(env, "integrity_written", False) or thresholds is not None

    # the channel is made for the check: the model must agree before the records count
    expected = case.cause if expect is None else expect
    assert len(results) == exchanges, f"{len(results)} measurements predicted"
    for index, result in enumerate(results):
        first = result.first_path
        env.log(f"{case.name} {index}: valid {result.valid}, causes "
                f"{integ.names(result.integrity)}, chain spread {first.spread_ps} ps")
        assert result.valid, f"{case.name}: the model gives an invalid result"
        assert result.integrity == expected, \
            f"{case.name}: the model gives causes {integ.names(result.integrity)}"
    flagged = [r for r in records if isinstance(r, ex.Record) and r.integrity]
    assert len(flagged) == (exchanges if expected else 0), \
        f"{len(flagged)} flagged records of {exchanges}"
    return records


async def check_case(env, case, off_bit):
    """The case flags its records, then flags none with its own enable clear"""
    tally = Tally()
    records = await run_case(env, case, 20, 2, first_tag=1)
    tally.add(records)
    await tally.check(env)
    status = await env.host.read32(regs.IRQ_STATUS)
    assert status & regs.IRQ_INTEGRITY, f"IRQ_STATUS {status:#x} without the integrity cause"

    # the same channels with only this check's enable clear
    base = case.thresholds or integ.Thresholds()
    quiet = integ.Thresholds(**{**base.__dict__, "enable": base.enable & ~off_bit})
    records = await run_case(env, case, 21, 2, first_tag=40, thresholds=quiet, expect=0)
    tally.add(records)
    await tally.check(env)


async def integrity_lead(env):
    """A copy of the frame ahead of the direct path by more than the lead span"""
    await check_case(env, LEAD, integ.LEAD)


async def integrity_spread(env):
    """An early path on one chain only"""
    await check_case(env, SPREAD, integ.SPREAD)


async def integrity_prepath(env):
    """Energy under the threshold ahead of the first path, clear of the block rounding"""
    await check_case(env, PREPATH, integ.PREPATH)


async def integrity_prepath_wrap(env):
    """Pre-path energy wrapped to the end of the CIR, at 64 and (AP-full) 2048 points"""
    tally = Tally()
    tally.add(await run_case(env, PREPATH_64, 22, 2, first_tag=1))
    if env.full:
        tally.add(await run_case(env, PREPATH_2048, 23, 2, first_tag=40))
    await tally.check(env)


async def integrity_registers(env):
    """Reset values, field widths and the AP-lite zeros of the integrity registers"""
    host = env.host
    await host.wait_sweep()
    words = integ.Thresholds.reset_words(full=env.full)
    for address, value in words.items():
        seen = await host.read32(address)
        assert seen == value, f"register {address:#06x} reads {seen:#x} after reset, expected {value:#x}"
    for name in regs.INTEG_COUNTERS:
        assert await host.counter(name) == 0, f"{name} is not zero after reset"

    # every field takes all ones and keeps nothing outside it
    for address, mask in regs.INTEG_MASKS.items():
        assert await host.write(address, 0xFFFFFFFF) == 0, f"write of {address:#06x} refused"
        seen = await host.read32(address)
        if not env.full and address == regs.INTEG_RTT_FLOOR:
            mask = 0
        if not env.full and address == regs.INTEG_CTRL:
            mask &= ~integ.RTT_FLOOR
        assert seen == mask, f"register {address:#06x} reads {seen:#x}, expected {mask:#x}"
        await host.write32(address, 0)
        assert await host.read32(address) == 0
    env.log(f"integrity registers: reset values {words}, fields {regs.INTEG_MASKS}")


async def integrity_interrupt(env):
    """The INTEGRITY cause outside the coalescing: set, masked, unmasked and cleared"""
    host = env.host
    await host.wait_sweep()

    # coalescing far away, so only the integrity cause can come
    await host.write32(regs.COAL_COUNT, 200)
    await host.write32(regs.COAL_TIME, 0)
    await host.write32(regs.IRQ_ENABLE, 0)
    tally = Tally()
    records = await run_case(env, LEAD, 24, 1, first_tag=1)
    tally.add(records)
    await tally.check(env)
    status = await host.read32(regs.IRQ_STATUS)
    assert status & regs.IRQ_INTEGRITY, f"IRQ_STATUS {status:#x} without the integrity cause"
    assert not status & regs.IRQ_RECORDS, f"IRQ_STATUS {status:#x}: the records were coalesced"
    await env.clock.cycles(2)
    assert read(env.dut.irq) == 0, "irq high with every cause masked"

    await host.write32(regs.IRQ_ENABLE, regs.IRQ_INTEGRITY)
    await env.clock.cycles(2)
    assert read(env.dut.irq) == 1, "irq low with the integrity cause enabled"
    await host.write32(regs.IRQ_STATUS, regs.IRQ_INTEGRITY)
    await env.clock.cycles(2)
    assert read(env.dut.irq) == 0, "irq high after the cause was cleared"
    status = await host.read32(regs.IRQ_STATUS)
    assert not status & regs.IRQ_INTEGRITY, f"IRQ_STATUS {status:#x} after the clear"

    # a record without a cause leaves it clear
    await host.write32(regs.IRQ_STATUS, 0xFF)
    quiet = integ.Thresholds(enable=integ.Thresholds().enable & ~integ.LEAD)
    tally.add(await run_case(env, LEAD, 25, 1, first_tag=40, thresholds=quiet, expect=0))
    await tally.check(env)
    status = await host.read32(regs.IRQ_STATUS)
    assert not status & regs.IRQ_INTEGRITY, f"IRQ_STATUS {status:#x} after an unflagged record"
    assert read(env.dut.irq) == 0
    await host.write32(regs.IRQ_ENABLE, 0)


async def integrity_rtt_floor(env):
    """Initiator exchanges under the RTT floor, one slightly negative (AP-full)"""
    session = 26
    thresholds = integ.Thresholds(rtt_floor=FLOOR_PS)
    before = len(env.host.flagged)
    peer, summary, config = await run_initiator(
        env, session, exchanges=len(FLOOR_RTTS), rtt_for=lambda index: FLOOR_RTTS[index],
        integrity=thresholds)
    peer.stop()
    check_summary(env, peer, summary, config, session)
    wanted = sum(1 for value in FLOOR_RTTS if value < FLOOR_PS)
    flagged = [entry for entry in env.host.flagged[before:] if entry[0] == 1]
    env.log(f"RTTs {FLOOR_RTTS} against a floor of {FLOOR_PS} ps: flagged records {flagged}, "
            f"summary n_flagged {summary['n_flagged']}, causes {summary['integrity']:#x}")
    assert [bits for _, _, _, bits in flagged] == [integ.RTT_FLOOR] * wanted, \
        f"flagged exchange records {flagged}"
    assert summary["n_flagged"] == wanted and summary["integrity"] == integ.RTT_FLOOR
    assert summary["n_stored"] == len(FLOOR_RTTS) - wanted
    tally = Tally()
    tally.add_flagged(env.host.flagged)
    await tally.check(env)

    # the same burst with the floor's enable clear stores every value
    session = 27
    quiet = integ.Thresholds(rtt_floor=FLOOR_PS, enable=integ.Thresholds().enable & ~integ.RTT_FLOOR)
    peer, summary, config = await run_initiator(
        env, session, exchanges=len(FLOOR_RTTS), rtt_for=lambda index: FLOOR_RTTS[index],
        integrity=quiet, first_tag=60)
    peer.stop()
    check_summary(env, peer, summary, config, session)
    assert summary["n_flagged"] == 0 and summary["integrity"] == 0
    assert summary["n_stored"] == len(FLOOR_RTTS)
    await tally.check(env)

