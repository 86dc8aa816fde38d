"""AP-full latency and throughput at 160 MHz with four chains"""

import time

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import tb  # noqa: F401  (puts the model on the path)
from swrmodel import channels
from swrmodel import exchange as ex
from swrmodel import measure as meas
from tb import exchtests, regs, sessions
from tb.config import program
from tb.env import Env
from tb.meastests import Tags
from tb.peer import ResponderPeer
from tb.phy import TAG_SHIFT

LOG2N = 11
BW_160 = 3
CHAINS = 4
TAPER = 320
TICK = 2000

LATENCY_TARGET = 40_000
PERIOD = 42_500
THROUGHPUT_COUNT = 20

LATENCY_SEEDS = (7000, 7001, 7002, 7008)  # 7008 reaches the fit's cap: five paths, 80 re-estimations
THROUGHPUT_SEEDS = (7100, 7101, 7102, 7103)

# The peak late in the CIR, the crossing 16 blocks before it and 46 blocks
# after the window start, where a search walking the block table would begin
BACKLOG_SEEDS = (7200, 7201)
BACKLOG_DEPTH = 512
FAR_DIRECT = 1500.0
FAR_ECHO = 2010.0
FAR_DIRECT_GAIN = 0.6
FAR_WINDOW = 2000
BLOCK = (1 << LOG2N) // 64


def seed():
    return int(cocotb.RANDOM_SEED)


def perf_config():
    return exchtests.exchange_config(LOG2N, tick=TICK, taper=TAPER)


def multipath_channel(channel_seed):
    """A channel of the accuracy recipe at 160 MHz and 2048 points"""
    rng = np.random.default_rng(channel_seed)
    return channels.random_channel(rng, 1 << LOG2N, 160, CHAINS,
                                   bins=channels.default_tones(1 << LOG2N))


def far_crossing_channel(channel_seed):
    """Four chains with a weak direct path and a stronger echo late in the CIR"""
    rng = np.random.default_rng(channel_seed)
    profiles = []
    for _ in range(CHAINS):
        phases = rng.uniform(0.0, 2 * np.pi, 2)
        profiles.append([channels.Path(FAR_DIRECT, complex(FAR_DIRECT_GAIN * np.exp(1j * phases[0]))),
                         channels.Path(FAR_ECHO, complex(np.exp(1j * phases[1])))])
    return channels.make_channel(profiles, n_fft=1 << LOG2N, bw_mhz=160,
                                 bins=channels.default_tones(1 << LOG2N), rng=rng)


class Probe:
    """Cycle of every first beat, result handshake and exchange record

    Each waits on an edge of a strobe instead of sampling every clock, so
    the monitor costs the simulator almost nothing. A cycle is the rising
    edge of clk that takes the beat or completes the handshake.
    """

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.first_beat = {}  # tag -> cycle
        self.last_beat = {}  # tag -> cycle
        self.result = {}  # tag -> (cycle, valid)
        self.record = {}  # (session, token) -> cycle

    def start(self):
        cocotb.start_soon(self._beats())
        cocotb.start_soon(self._results())
        cocotb.start_soon(self._records())

    def _cycle(self):
        # the strobe changed after edge now(), so the next edge samples it
        return self.env.clock.now() + 1

    async def _beats(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.s_tone_tvalid)
            await ReadOnly()
            tag = (int(dut.s_tone_tuser.value) >> TAG_SHIFT) & 0xFF
            self.first_beat[tag] = self._cycle()
            await FallingEdge(dut.s_tone_tvalid)
            # tvalid drops at the edge that takes the last beat
            self.last_beat[tag] = self.env.clock.now()

    async def _results(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.probe_result_fire)
            await ReadOnly()
            tag = int(dut.probe_result_tag.value)
            self.result[tag] = (self._cycle(), int(dut.probe_result_valid.value))

    async def _records(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.probe_record_fire)
            await ReadOnly()
            record = ex.decode(int(dut.probe_record_data.value))
            if isinstance(record, ex.Record):
                self.record[(record.session, record.token)] = self._cycle()

    def beat_span(self, tag):
        return self.last_beat[tag] - self.first_beat[tag] + 1

    def latency(self, tag):
        return self.result[tag][0] - self.first_beat[tag]


@cocotb.test()
async def top_perf_latency(dut):
    """First tone beat to the arrival time, and to the exchange record"""
    started = time.monotonic()
    env = Env(dut, seed())
    await env.start()
    probe = Probe(env)
    probe.start()
    config = perf_config()
    env.host.ring_log2 = 6
    await env.host.wait_sweep()
    await program(env.host, config)

    session = 1
    tags = Tags()
    frames = {}  # token -> (channel seed, RX tag)

    def channel_for(request):
        channel_seed = LATENCY_SEEDS[(request.token - 1) % len(LATENCY_SEEDS)]
        # the peer takes the RX tag right after choosing the channel
        frames[request.token] = (channel_seed, tags.next)
        env.log(f"exchange {request.token}: channel {channel_seed}, RX tag {tags.next}")
        return multipath_channel(channel_seed)

    peer = ResponderPeer(env, config, exchtests.predictor(config, BW_160), channel_for, BW_160,
                         seed=env.seed, tags=tags)
    peer.start()
    await env.host.start_ring()
    exchanges = len(LATENCY_SEEDS)
    peer.add_session(session, sessions.Session(exchanges=exchanges))
    await sessions.responder(env.host, session, exchanges=exchanges)
    await env.host.write32(regs.CTRL, regs.CTRL_INGEST | regs.CTRL_REFINE | regs.CTRL_XCHG)

    for _ in range(200):
        await env.clock.cycles(2000)
        for word in await env.host.collect():
            peer.scoreboard.observe(word)
        if peer.scoreboard.matched >= exchanges and not peer.scoreboard.expected:
            break
    for task in peer.tasks:
        if not task.done():
            task.cancel()
    assert not peer.errors, f"{len(peer.errors)} request errors, first: {peer.errors[0]}"
    peer.scoreboard.check()

    # print the figures per channel, then check them
    figures = []
    for token in sorted(frames):
        channel_seed, tag = frames[token]
        assert tag in probe.first_beat, f"no tone beat seen for tag {tag}"
        assert tag in probe.result, f"no result handshake seen for tag {tag}"
        assert (session, token) in probe.record, f"no record seen for token {token}"
        span = probe.beat_span(tag)
        to_result = probe.latency(tag)
        to_record = probe.record[(session, token)] - probe.first_beat[tag]
        figures.append((channel_seed, to_result, to_record))
        env.log(f"channel {channel_seed}: beats over {span} cycles, first beat to arrival time "
                f"{to_result} cycles, to exchange record {to_record} cycles, "
                f"result {'valid' if probe.result[tag][1] else 'invalid'}")
        assert span == CHAINS * len(channels.default_tones(1 << LOG2N)), \
            f"the chains of tag {tag} were not delivered back to back ({span} cycles)"
    worst = max(figure[1] for figure in figures)
    env.log(f"latency at 160 MHz, {CHAINS} chains, 2048 points: worst {worst} cycles over "
            f"{len(figures)} channels, target {LATENCY_TARGET}; test took "
            f"{time.monotonic() - started:.0f} s")
    assert worst <= LATENCY_TARGET, f"latency {worst} cycles exceeds {LATENCY_TARGET}"
    env.check_ports()


@cocotb.test()
async def top_perf_throughput(dut):
    """Twenty measurements 42,500 cycles apart, none dropped busy"""
    started = time.monotonic()
    env = Env(dut, seed())
    await env.start()
    probe = Probe(env)
    probe.start()
    config = perf_config()
    await env.host.wait_sweep()
    await program(env.host, config)

    # predict each channel once, every measurement reuses one of them
    model = exchtests.meas_config(config)
    rng = np.random.default_rng(seed())
    frames = []
    for channel_seed in THROUGHPUT_SEEDS:
        channel = multipath_channel(channel_seed)
        toff = int(rng.integers(-300, 300))
        result = meas.measure(model, [channel.beats(c) for c in range(CHAINS)], toff, BW_160)
        frames.append((channel_seed, channel, toff, result.valid))
        env.log(f"channel {channel_seed}: model says {'valid' if result.valid else 'invalid'}")

    names = [name for name in regs.COUNTER_NAMES if name.startswith("DROP_")]
    names += ["MEAS_DONE", "MEAS_INVALID"]
    before = {name: await env.host.counter(name) for name in names}

    # start a measurement every period, its RX event and CFO just before
    tags = Tags(first=1)
    sent = []
    base = env.clock.now() + 100
    for index in range(THROUGHPUT_COUNT):
        channel_seed, channel, toff, valid = frames[index % len(frames)]
        tag = tags.take()
        start = base + index * PERIOD
        await env.clock.cycles(start - 20 - env.clock.now())
        await env.phy.rx_event(tag, BW_160, 0, CHAINS, int(rng.integers(-40, 40)), toff,
                               int(rng.integers(0, 2352)))
        await env.phy.cfo(tag, channel.cfo_hz)
        await env.clock.cycles(start - 1 - env.clock.now())
        cocotb.start_soon(env.phy.measurement(tag, channel))
        sent.append((tag, channel_seed, valid))
        env.log(f"measurement {index + 1} of {THROUGHPUT_COUNT}: tag {tag}, channel {channel_seed}")

    # let the last one finish
    last_tag = sent[-1][0]
    for _ in range(100):
        if last_tag in probe.result:
            break
        await env.clock.cycles(1000)
    await env.clock.cycles(100)
    after = {name: await env.host.counter(name) for name in names}
    delta = {name: after[name] - before[name] for name in names}
    env.log(f"counters over the run: {delta}")

    # print every measurement, then check
    starts = [probe.first_beat[tag] for tag, _, _ in sent if tag in probe.first_beat]
    gaps = [b - a for a, b in zip(starts, starts[1:])]
    if gaps:
        env.log(f"first beats {min(gaps)} to {max(gaps)} cycles apart")
    wrong = []
    latencies = []
    for tag, channel_seed, valid in sent:
        if tag not in probe.result:
            env.log(f"tag {tag} (channel {channel_seed}): no result")
            wrong.append(tag)
            continue
        latency = probe.latency(tag)
        latencies.append(latency)
        seen = probe.result[tag][1]
        env.log(f"tag {tag} (channel {channel_seed}): {latency} cycles, "
                f"{'valid' if seen else 'invalid'}, model {'valid' if valid else 'invalid'}")
        if seen != int(valid):
            wrong.append(tag)
    expected_valid = sum(1 for _, _, valid in sent if valid)
    env.log(f"throughput: {len(latencies)} of {THROUGHPUT_COUNT} measurements {PERIOD} cycles "
            f"apart accepted, {delta['DROP_BUSY']} busy drops, worst latency "
            f"{max(latencies) if latencies else 'none'} cycles; test took "
            f"{time.monotonic() - started:.0f} s")
    assert gaps and max(gaps) <= PERIOD, "the measurements were not sent at the period"
    assert delta["DROP_BUSY"] == 0, f"{delta['DROP_BUSY']} measurements dropped busy"
    dropped = {name: value for name, value in delta.items() if name.startswith("DROP_") and value}
    assert not dropped, f"measurements dropped: {dropped}"
    assert not wrong, f"tags without the model's result: {wrong}"
    assert delta["MEAS_DONE"] == expected_valid, \
        f"{delta['MEAS_DONE']} valid results, model {expected_valid}"
    assert delta["MEAS_INVALID"] == THROUGHPUT_COUNT - expected_valid, \
        f"{delta['MEAS_INVALID']} invalid results, model {THROUGHPUT_COUNT - expected_valid}"
    env.check_ports()


@cocotb.test()
async def top_perf_backlog_far_crossing(dut):
    """Backlog high-water mark at line rate with the crossing far from the peak"""
    started = time.monotonic()
    env = Env(dut, seed())
    await env.start()
    probe = Probe(env)
    probe.start()
    config = perf_config()
    config.detector.window = FAR_WINDOW
    await env.host.wait_sweep()
    await program(env.host, config)

    # check the geometry in the model before sending anything
    model = exchtests.meas_config(config)
    frames = []
    for channel_seed in BACKLOG_SEEDS:
        channel = far_crossing_channel(channel_seed)
        beats = [channel.beats(c) for c in range(CHAINS)]
        _, summaries, first = meas.detect(model, beats, 0, BW_160)
        for summary, detection in zip(summaries, first.chains):
            assert detection.found, f"channel {channel_seed}: chain {summary.chain} has no crossing"
            start = (summary.peak_idx - FAR_WINDOW + 1) % (1 << LOG2N)
            crossing = detection.cross_delay % (1 << LOG2N)
            before_peak = summary.peak_idx // BLOCK - crossing // BLOCK
            after_start = crossing // BLOCK - start // BLOCK
            env.log(f"channel {channel_seed}, chain {summary.chain}: window start {start}, "
                    f"crossing {crossing}, peak {summary.peak_idx}; the crossing is "
                    f"{after_start} blocks after the start and {before_peak} before the peak")
            assert before_peak >= 12 and after_start >= 40, "the crossing is not where planned"
        result = meas.measure(model, beats, 0, BW_160)
        frames.append((channel_seed, channel, result.valid))

    # send the measurements a period apart, chains back to back
    tags = Tags(first=1)
    sent = []
    base = env.clock.now() + 100
    for index, (channel_seed, channel, valid) in enumerate(frames):
        tag = tags.take()
        start = base + index * PERIOD
        await env.clock.cycles(start - 20 - env.clock.now())
        await env.phy.rx_event(tag, BW_160, 0, CHAINS, 0, 0, 0)
        await env.phy.cfo(tag, channel.cfo_hz)
        await env.clock.cycles(start - 1 - env.clock.now())
        cocotb.start_soon(env.phy.measurement(tag, channel))
        sent.append((tag, channel_seed, valid))
        env.log(f"measurement {index + 1} of {len(frames)}: tag {tag}, channel {channel_seed}")

    last_tag = sent[-1][0]
    for _ in range(100):
        if last_tag in probe.result:
            break
        await env.clock.cycles(1000)

    # read the ingest's high-water mark through the hierarchy
    high = int(dut.dut.u_core.u_ingest.backlog_high.value)
    for tag, channel_seed, valid in sent:
        assert tag in probe.result, f"tag {tag} (channel {channel_seed}): no result"
        assert probe.beat_span(tag) == CHAINS * len(channels.default_tones(1 << LOG2N)), \
            f"the chains of tag {tag} were not delivered back to back"
        env.log(f"tag {tag} (channel {channel_seed}): {probe.latency(tag)} cycles, "
                f"{'valid' if probe.result[tag][1] else 'invalid'}, "
                f"model {'valid' if valid else 'invalid'}")
        assert probe.result[tag][1] == int(valid), f"tag {tag}: result differs from the model"
    env.log(f"backlog high-water mark {high} of {BACKLOG_DEPTH} entries; test took "
            f"{time.monotonic() - started:.0f} s")
    assert high < BACKLOG_DEPTH, f"backlog reached {high} of {BACKLOG_DEPTH}"
    env.check_ports()
