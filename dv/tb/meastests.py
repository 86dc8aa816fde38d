"""Measurement admission checks seen through the counters"""

import numpy as np

from swrmodel import channels
from swrmodel import exchange as ex
from swrmodel import ingest
from swrmodel.ingest import Descriptor, ToneMap

from . import regs
from .config import BlockConfig, program, standard_map
from .signals import read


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


def measurement_config(log2n=6):
    """The default tones at map 0 and the detector set for the transform size"""
    config = BlockConfig()
    config.detector.window = min(64, 1 << log2n)
    config.detector.tail_start = (1 << log2n) // 2
    config.detector.tail_log2len = log2n - 2
    config.detector.precursor = (1 << log2n) // 4
    config.add_map(0, standard_map(log2n))
    return config


async def setup_measurements(env, log2n=6, bw=0, chains=None):
    """One tone map at map 0 and the detector defaults"""
    config = measurement_config(log2n)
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


async def unloaded_map_after_reset(env):
    """Every map valid before a reset, four loaded after it: map 5 is dropped with the map cause"""
    log2n, bw = 6, 0
    good = channels.single_path(4.25, n_fft=1 << log2n, bw_mhz=20, chains=2, seed=1,
                                bins=channels.default_tones(1 << log2n))
    await env.host.wait_sweep()
    for index in range(8):
        await env.host.write32(regs.MAP_CTRL + 8 * index, regs.map_ctrl(1, log2n, 0))
        await env.host.write32(regs.MAP_SIZE + 8 * index, regs.map_size(120, 0))
    env.log("every map written valid before the reset")

    await env.reset()
    config = BlockConfig()
    config.detector.window = min(64, 1 << log2n)
    config.detector.tail_start = (1 << log2n) // 2
    config.detector.tail_log2len = log2n - 2
    config.detector.precursor = (1 << log2n) // 4
    for index in range(4):
        config.add_map(index, standard_map(log2n))
    await env.host.wait_sweep()
    await program(env.host, config)
    for index in range(4, 8):
        ctrl = await env.host.read32(regs.MAP_CTRL + 8 * index)
        assert ctrl == 0, f"MAP_CTRL {index} reads {ctrl:#x} after reset"
    env.log("maps 0 to 3 loaded after the reset, maps 4 to 7 read as cleared")

    tags = Tags()
    before = await counters(env.host, ["DROP_MAP", "MEAS_DONE"])
    await send_measurement(env, tags.take(), good, bw, tone_map=5)
    await wait_counter(env, "DROP_MAP", before["DROP_MAP"] + 1)
    env.log("measurement naming map 5 dropped with the map cause")
    await send_measurement(env, tags.take(), good, bw, tone_map=3)
    await wait_counter(env, "MEAS_DONE", before["MEAS_DONE"] + 1)
    after = await counters(env.host, ["DROP_MAP"])
    assert after["DROP_MAP"] == before["DROP_MAP"] + 1, "a loaded map was dropped"
    env.log("measurement naming loaded map 3 completed")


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


DROP_NAMES = regs.COUNTER_NAMES[:9]


async def counter_steps(env, before):
    after = await counters(env.host, DROP_NAMES)
    return {name: after[name] - before[name] for name in DROP_NAMES if after[name] != before[name]}


async def check_drop_cause(env):
    """DROP_THRESH is 1 after reset, so the first drop sets the DROP cause and irq"""
    await env.host.write32(regs.IRQ_ENABLE, regs.IRQ_DROP)
    status = await env.host.read32(regs.IRQ_STATUS)
    assert status & regs.IRQ_DROP, f"IRQ_STATUS {status:#x} after the first drop"
    await env.clock.cycles(1)
    assert read(env.dut.irq) == 1, "irq low with the DROP cause set and enabled"
    await env.host.write32(regs.IRQ_STATUS, regs.IRQ_DROP)
    await env.host.write32(regs.IRQ_ENABLE, 0)


async def good_measurement(env, tag, log2n=6):
    """A measurement after the drops still gives a result"""
    before = await env.host.counter("MEAS_DONE")
    good = channels.single_path(4.25, n_fft=1 << log2n, bw_mhz=20, chains=2, seed=tag,
                                bins=channels.default_tones(1 << log2n))
    await send_measurement(env, tag, good, 0)
    await wait_counter(env, "MEAS_DONE", before + 1)


def cause_counter(status):
    """Counter name of a drop status of meas_status_e"""
    return status.replace("MEAS_", "")


def limits(env):
    return ingest.FULL_LIMITS if env.full else ingest.LITE_LIMITS


async def drop_no_event(env):
    """Tones for a tag with no RX event are dropped MEAS_DROP_NOEVT"""
    config = await setup_measurements(env)
    expected = cause_counter(ingest.admission(config.maps[0], 2, 0, hit=False, limits=limits(env)))
    before = await counters(env.host, DROP_NAMES)
    channel = channels.single_path(4.25, n_fft=64, bw_mhz=20, chains=2, seed=2,
                                   bins=channels.default_tones(64))
    await send_measurement(env, 0x41, channel, 0, event=False)
    await wait_counter(env, expected, before[expected] + 1)
    await env.clock.cycles(2000)
    steps = await counter_steps(env, before)
    env.log(f"counter steps after tones with no event: {steps}")
    assert steps == {expected: 1}, f"counter steps {steps}, expected one {expected}"
    await check_drop_cause(env)
    await good_measurement(env, 0x42)


# Map 1 delivers its tones in the top 412 bins of 1024, so the walk reaches
# the first of them only after the backlog has filled
OVERFLOW_BINS = range(100, 512)


async def backlog_overflow(env):
    """Beats that find the backlog full abandon the measurement MEAS_DROP_OVFL"""
    config = measurement_config()
    config.add_map(1, ToneMap.from_bins(10, take=OVERFLOW_BINS))
    await env.host.wait_sweep()
    await program(env.host, config)
    before = await counters(env.host, DROP_NAMES)
    channel = channels.single_path(3.0, n_fft=1024, bw_mhz=80, chains=2, seed=5,
                                   bins=list(OVERFLOW_BINS))
    await send_measurement(env, 0x51, channel, 2, tone_map=1)
    await wait_counter(env, "DROP_OVFL", before["DROP_OVFL"] + 1)
    await env.clock.cycles(20000)
    steps = await counter_steps(env, before)
    env.log(f"counter steps after the overflow: {steps}")
    assert steps.get("DROP_OVFL") == 1, f"counter steps {steps}, expected one DROP_OVFL"
    assert "MEAS_DONE" not in steps and "MEAS_INVALID" not in steps, \
        f"the abandoned measurement gave a result: {steps}"
    await check_drop_cause(env)
    await good_measurement(env, 0x52)


async def size_beyond_build(env):
    """AP-lite drops 2048 points, three chains and 160 MHz MEAS_DROP_SIZE"""
    config = await setup_measurements(env)
    # map 1 is a valid 2048-point descriptor, which only the size check refuses
    big = ToneMap.from_bins(11, take=channels.default_tones(2048), base=4096)
    await env.host.write32(regs.MAP_CTRL + 8, regs.map_ctrl(1, big.log2n, big.base))
    await env.host.write32(regs.MAP_SIZE + 8, regs.map_size(big.tone_count, 0))
    assert await env.host.read32(regs.MAP_CTRL + 8) == regs.map_ctrl(1, big.log2n, big.base)
    descriptors = {0: config.maps[0], 1: big}
    before = await counters(env.host, DROP_NAMES)
    channel = channels.single_path(4.25, n_fft=64, bw_mhz=20, chains=3, seed=3,
                                   bins=channels.default_tones(64))
    cases = (("2048 points", dict(bw=2, tone_map=1, chains=1)),
             ("three chains", dict(bw=0, tone_map=0, chains=3)),
             ("160 MHz", dict(bw=3, tone_map=0, chains=2)))
    tags = Tags(0x61)
    for count, (name, case) in enumerate(cases, start=1):
        status = ingest.admission(descriptors[case["tone_map"]], case["chains"], case["bw"],
                                  limits=limits(env))
        assert status == "MEAS_DROP_SIZE", f"{name}: the model says {status}"
        tag = tags.take()
        await env.phy.rx_event(tag, case["bw"], case["tone_map"], case["chains"], 0, 0, 0)
        await env.clock.cycles(4)
        await env.phy.measurement(tag, channel, chains=range(min(case["chains"], 2)))
        await wait_counter(env, "DROP_SIZE", before["DROP_SIZE"] + count)
        env.log(f"{name}: dropped")
    await env.clock.cycles(2000)
    steps = await counter_steps(env, before)
    env.log(f"counter steps after the oversized measurements: {steps}")
    assert steps == {"DROP_SIZE": len(cases)}, f"counter steps {steps}"
    await check_drop_cause(env)
    await good_measurement(env, tags.take())
    return config


async def map_checks(env):
    """Each descriptor check alone drops MEAS_DROP_MAP, and a map at each limit is admitted"""
    config = measurement_config()
    every_bin = np.arange(-32, 32)
    tones = config.maps[0].tone_count
    limit_maps = {2: ("tone count equal to N", standard_map(6, bins=every_bin)),
                  3: ("taper of half the tones", standard_map(6, taper=tones // 2)),
                  4: ("map ending at the code space", standard_map(6))}
    for index, (_, tone_map) in limit_maps.items():
        config.add_map(index, tone_map)
    limit_maps[4][1].base = ingest.CODE_TABLE - 64
    await env.host.wait_sweep()
    await program(env.host, config)

    # one check failed at a time on map 1, and in AP-lite the map checked ahead of the size
    taper_over = tones // 2 + 1
    cases = [("not valid", Descriptor(False, 6, 0, tones, 2), 0),
             ("log2n below 6", Descriptor(True, 5, 0, 20, 2), 0),
             ("log2n above 11", Descriptor(True, 12, 0, tones, 2), 0),
             ("no tones", Descriptor(True, 6, 0, 0, 0), 0),
             ("tone count above N", Descriptor(True, 6, 0, 65, 2), 0),
             ("taper over half the tones", Descriptor(True, 6, 0, tones, taper_over), 0),
             ("map past the code space", Descriptor(True, 6, ingest.CODE_TABLE - 48, tones, 2), 0)]
    if not env.full:
        cases.append(("taper over half the tones at 160 MHz",
                      Descriptor(True, 6, 0, tones, taper_over), 3))
    channel = channels.single_path(4.25, n_fft=64, bw_mhz=20, chains=2, seed=11,
                                   bins=channels.default_tones(64))
    tags = Tags(0x81)
    for name, descriptor, bw in cases:
        status = ingest.admission(descriptor, 2, bw, limits=limits(env))
        assert status == "MEAS_DROP_MAP", f"{name}: the model says {status}"
        await env.host.write32(regs.MAP_CTRL + 8,
                               regs.map_ctrl(descriptor.valid, descriptor.log2n, descriptor.base))
        await env.host.write32(regs.MAP_SIZE + 8, regs.map_size(descriptor.tone_count, descriptor.taper))
        before = await counters(env.host, DROP_NAMES)
        await send_measurement(env, tags.take(), channel, bw, tone_map=1)
        await wait_counter(env, "DROP_MAP", before["DROP_MAP"] + 1)
        await env.clock.cycles(2000)
        steps = await counter_steps(env, before)
        env.log(f"{name}: counter steps {steps}")
        assert steps == {"DROP_MAP": 1}, f"{name}: counter steps {steps}, expected one DROP_MAP"
    await check_drop_cause(env)

    # each limit admitted, with a result and no drop
    for index, (name, tone_map) in limit_maps.items():
        status = ingest.admission(tone_map, 2, 0, limits=limits(env))
        assert status == "MEAS_PENDING", f"{name}: the model says {status}"
        measured = channels.single_path(4.25, n_fft=64, bw_mhz=20, chains=2, seed=index,
                                        bins=tone_map.delivered_bins())
        before = await counters(env.host, DROP_NAMES)
        await send_measurement(env, tags.take(), measured, 0, tone_map=index)
        for _ in range(100):
            steps = await counter_steps(env, before)
            if steps:
                break
            await env.clock.cycles(200)
        await env.clock.cycles(2000)
        steps = await counter_steps(env, before)
        env.log(f"{name}: counter steps {steps}")
        assert steps in ({"MEAS_DONE": 1}, {"MEAS_INVALID": 1}), \
            f"{name}: counter steps {steps}, expected one result and no drop"


# Descriptor of a map after the reset sweep, before the host writes it
CLEARED_MAP = ToneMap(0, [], valid=False)
LOADED_MAPS = 4
UNLOADED_MAP = 5


def all_maps_config(count):
    config = BlockConfig()
    config.detector.window = 64
    config.detector.tail_start = 32
    config.detector.tail_log2len = 4
    config.detector.precursor = 16
    for index in range(count):
        config.add_map(index, standard_map(6))
    return config


async def unloaded_map(env):
    """After a reset only the maps written since are valid, so an unloaded map drops"""
    from . import exchtests
    from .peer import wait_measurements

    # load every map and measure map 5
    await env.host.wait_sweep()
    await program(env.host, all_maps_config(8))
    channel = channels.single_path(4.25, n_fft=64, bw_mhz=20, chains=2, seed=7,
                                   bins=channels.default_tones(64))
    await send_measurement(env, 0x71, channel, 0, tone_map=UNLOADED_MAP)
    await wait_measurements(env, 1)
    env.log(f"map {UNLOADED_MAP} measured while loaded")

    # reset, then load maps 0 to 3 only
    await env.reset()
    await env.host.wait_sweep()
    await program(env.host, all_maps_config(LOADED_MAPS))
    for index in range(LOADED_MAPS, 8):
        ctrl = await env.host.read32(regs.MAP_CTRL + 8 * index)
        assert ctrl == 0, f"MAP_CTRL of map {index} reads {ctrl:#x} after reset"
    expected = cause_counter(ingest.admission(CLEARED_MAP, 2, 0, limits=limits(env)))
    assert expected == "DROP_MAP", f"the model says {expected}"
    before = await counters(env.host, DROP_NAMES)
    await send_measurement(env, 0x72, channel, 0, tone_map=UNLOADED_MAP)
    await wait_counter(env, expected, before[expected] + 1)
    await env.clock.cycles(3000)
    steps = await counter_steps(env, before)
    env.log(f"counter steps after a measurement on unloaded map {UNLOADED_MAP}: {steps}")
    assert steps == {expected: 1}, f"counter steps {steps}, expected one {expected}"

    # run an exchange on the unloaded map, then one on map 0
    def tone_map(request):
        return UNLOADED_MAP if request.token == 1 else 0

    def predict_for(config):
        loaded = exchtests.predictor(config, 0)

        def predict(channel, rx_event, t_base, epoch):
            if rx_event.tone_map in config.maps:
                return loaded(channel, rx_event, t_base, epoch)
            status = ingest.admission(CLEARED_MAP, channel.chains, 0, limits=limits(env))
            return ex.Stamp(status, 0, epoch, channel.cfo_hz)

        return predict

    async def settle(request, finished):
        if request.token == 1:
            await wait_counter(env, expected, exchange_before[expected] + 1)
        else:
            await wait_measurements(env, finished + 1)

    def adjust(config):
        for index in range(1, LOADED_MAPS):
            config.add_map(index, standard_map(6))

    exchange_before = await counters(env.host, DROP_NAMES)
    peer, records = await exchtests.run_responders(
        env, [21], exchanges=2, adjust=adjust, predict_for=predict_for,
        peer_options=dict(tone_map=tone_map, settle=settle))
    by_token = {r.token: r for r in records if isinstance(r, ex.Record)}
    dropped = by_token[1]
    assert (dropped.status_name, dropped.toa_valid, dropped.t4) == ("XST_INVALID", 0, 0), \
        f"record of the exchange on the unloaded map: {dropped}"
    follow = exchtests.request_of(env, 21, 2)
    assert follow.fu_valid == 0, "the request after the dropped measurement carried stamps"
    steps = await counter_steps(env, exchange_before)
    env.log(f"counter steps over the two exchanges: {steps}")
    results = steps.get("MEAS_DONE", 0) + steps.get("MEAS_INVALID", 0)
    assert steps.get(expected) == 1 and results == 1, f"counter steps {steps}"
