"""Measurement admission checks seen through the counters"""

from swrmodel import channels

from . import regs
from .config import BlockConfig, program, standard_map


class Tags:
    """Frame tags in sequence, as the PHY assigns them"""

    def __init__(self, first=1):
        self.next = first

    def take(self):
        tag = self.next
        self.next = (self.next + 1) & 0xFF
        return tag


async def counters(host, names):
    return {name: await host.counter(name) for name in names}


async def wait_counter(env, name, value, limit=200000, step=200):
    for _ in range(limit // step):
        if await env.host.counter(name) >= value:
            return
        await env.clock.cycles(step)
    raise AssertionError(f"counter {name} did not reach {value}")


async def setup_measurements(env, log2n=6, bw=0, chains=None):
    """One tone map at map 0 and the detector defaults"""
    config = BlockConfig()
    config.detector.window = min(64, 1 << log2n)
    config.detector.tail_start = (1 << log2n) // 2
    config.detector.tail_log2len = log2n - 2
    config.detector.precursor = (1 << log2n) // 4
    config.add_map(0, standard_map(log2n))
    await env.host.wait_sweep()
    await program(env.host, config)
    return config


async def send_measurement(env, tag, channel, bw, coarse=0, toff=0, phase=0,
                           tone_map=0, chains=None, event=True, **kwargs):
    count = channel.chains if chains is None else chains
    if event:
        await env.phy.rx_event(tag, bw, tone_map, count, coarse, toff, phase)
        await env.clock.cycles(4)
    await env.phy.measurement(tag, channel, **kwargs)


async def admission_drops(env):
    """Each drop cause once, then a good and an undetectable measurement"""
    log2n, bw = 6, 0
    config = await setup_measurements(env, log2n, bw)
    tags = Tags()
    good = channels.single_path(4.25, n_fft=1 << log2n, bw_mhz=20, chains=2, seed=1,
                                bins=channels.default_tones(1 << log2n))
    names = list(regs.COUNTER_NAMES[:9])
    before = await counters(env.host, names)

    # beats with no RX event
    await send_measurement(env, tags.take(), good, bw, event=False)
    await wait_counter(env, "DROP_NOEVT", before["DROP_NOEVT"] + 1)
    env.log("no-event measurement dropped")

    # a map that is not valid
    await send_measurement(env, tags.take(), good, bw, tone_map=5)
    await wait_counter(env, "DROP_MAP", before["DROP_MAP"] + 1)
    env.log("invalid-map measurement dropped")

    # more chains than the build has, only possible in AP-lite
    if not env.full:
        tag = tags.take()
        await env.phy.rx_event(tag, bw, 0, 4, 0, 0, 0)
        await env.clock.cycles(4)
        await env.phy.measurement(tag, good, chains=[0])
        await wait_counter(env, "DROP_SIZE", before["DROP_SIZE"] + 1)
        env.log("oversized measurement dropped")

    # a first beat that is not of chain 0
    tag = tags.take()
    await env.phy.rx_event(tag, bw, 0, 2, 0, 0, 0)
    await env.clock.cycles(4)
    await env.phy.measurement(tag, good, chains=[1])
    await wait_counter(env, "DROP_COUNT", before["DROP_COUNT"] + 1)
    env.log("measurement starting on chain 1 dropped")

    # a measurement cut short by the next tag, which then finds the path busy
    first, second = tags.take(), tags.take()
    await env.phy.rx_event(first, bw, 0, 2, 0, 0, 0)
    await env.phy.rx_event(second, bw, 0, 2, 0, 0, 0)
    await env.clock.cycles(4)
    await env.phy.measurement(first, good, chains=[0])
    await env.phy.measurement(second, good)
    await wait_counter(env, "DROP_INCMP", before["DROP_INCMP"] + 1)
    await wait_counter(env, "DROP_BUSY", before["DROP_BUSY"] + 1)
    env.log("incomplete measurement abandoned and the next one dropped busy")

    # a good measurement and one with nothing to detect
    await send_measurement(env, tags.take(), good, bw)
    await wait_counter(env, "MEAS_DONE", before["MEAS_DONE"] + 1)
    noise = channels.noise_only(n_fft=1 << log2n, bw_mhz=20, chains=2, seed=3)
    await send_measurement(env, tags.take(), noise, bw)
    await wait_counter(env, "MEAS_INVALID", before["MEAS_INVALID"] + 1)
    after = await counters(env.host, names)
    env.log(f"counters after admission checks: {after}")
    return config
