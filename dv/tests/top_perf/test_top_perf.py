"""AP-full latency and throughput at 160 MHz with four chains"""

import time

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import tb  # noqa: F401  (puts the model on the path)
from swrmodel import channels
from swrmodel import exchange as ex
from swrmodel import ingest
from swrmodel import measure as meas
from swrmodel.integrity import Thresholds
from swrmodel.pkg import struct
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
SUPER_BLOCK = 8 * BLOCK

# The window starts one sample after an early path at the head of super-block
# 1, and the crossing is the last sample of a later super-block, either at the
# foot of a 16-sample rise or on the peak itself. A pre-path span of 256
# behind a guard of 8 gives 8 pre-path blocks.
HOLD_SEEDS = (7300, 7301, 7302, 7303)
HOLD_EARLY = 256
HOLD_PEAK = 1023
HOLD_RISE = 767
HOLD_WINDOW = HOLD_PEAK - HOLD_EARLY
HOLD_TAIL_START = 1536
HOLD_EARLY_DB = -5.0
HOLD_RISE_SAMPLES = 16
HOLD_RISE_DB = -7.5
HOLD_RISE_STEP_DB = 0.4
HOLD_PREPATH_SPAN = 256
HOLD_PREPATH_GUARD = 8
HOLD_PREPATH_BLOCKS = 8
HOLD_BOUND = 144
LOCAL_CAP = 15
SEARCH_WORDS = 2 * BLOCK + 18

FP_RESULT = struct("fp_result_t")
FP_FLAGS = struct("fp_flags_t")
MEAS_RESULT = struct("meas_result_t")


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


def hold_rise_gains():
    """Path gains whose band-limited sum rises by the same step at every sample

    A plain geometric ramp ripples at both ends under the taper's sidelobes,
    which would end the local-peak search early, so the gains are solved
    against the tone map's own response at whole-sample offsets.
    """
    n = 1 << LOG2N
    bins = channels.default_tones(n)
    weights = np.array([ingest.window_weight(r, len(bins), TAPER) for r in range(len(bins))],
                       dtype=float)

    def response(offset):
        return float(np.sum(weights * np.cos(2 * np.pi * bins * offset / n)) / np.sum(weights))

    steps = np.arange(HOLD_RISE_SAMPLES)
    target = 10 ** ((HOLD_RISE_DB + HOLD_RISE_STEP_DB * steps) / 20)
    matrix = np.array([[response(row - column) for column in steps] for row in steps])
    return np.linalg.solve(matrix, target)


def longest_hold_channel(channel_seed, rise):
    """Four chains with an early path before the window and a late crossing"""
    rng = np.random.default_rng(channel_seed)
    gains = hold_rise_gains() if rise else []
    early = 10 ** (HOLD_EARLY_DB / 20)
    profiles = []
    for _ in range(CHAINS):
        phases = rng.uniform(0.0, 2 * np.pi, 3)
        paths = [channels.Path(float(HOLD_EARLY), complex(early * np.exp(1j * phases[0]))),
                 channels.Path(float(HOLD_PEAK), complex(np.exp(1j * phases[1])))]
        for step, gain in enumerate(gains):
            paths.append(channels.Path(float(HOLD_RISE + step),
                                       complex(gain * np.exp(1j * phases[2]))))
        profiles.append(paths)
    return channels.make_channel(profiles, n_fft=1 << LOG2N, bw_mhz=160,
                                 bins=channels.default_tones(1 << LOG2N), rng=rng)


def longest_hold_config():
    config = perf_config()
    config.detector.window = HOLD_WINDOW
    config.detector.tail_start = HOLD_TAIL_START
    config.integrity = Thresholds(prepath_span=HOLD_PREPATH_SPAN,
                                  prepath_guard=HOLD_PREPATH_GUARD)
    return config


def hold_geometry(summary, detection, rise):
    """Where the search and the pre-path check go on one chain, from the model"""
    n = 1 << LOG2N
    start = (summary.peak_idx - HOLD_WINDOW + 1) % n
    first_block = start // BLOCK
    first_block_end = (first_block + 1) * BLOCK
    inside = max(summary.power[start:first_block_end])
    crossing = detection.cross_delay % n
    walk = detection.peak_delay - detection.cross_delay
    geometry = dict(start=start, first_block=first_block, crossing=crossing, walk=walk,
                    first_block_max=summary.block_max[first_block], inside_max=inside,
                    threshold=detection.threshold, prepath=len(detection.prepath_blocks),
                    words=first_block_end - start + crossing % BLOCK + 1 + walk)
    problems = []
    if not detection.found:
        problems.append("no crossing")
    if start % BLOCK == 0:
        problems.append(f"the window starts on a block boundary ({start})")
    if summary.block_max[first_block] < detection.threshold:
        problems.append("the partial first block does not reach the threshold")
    if inside >= detection.threshold:
        problems.append("the partial first block crosses inside the window")
    if crossing % BLOCK != BLOCK - 1:
        problems.append(f"the crossing {crossing} is not the last sample of its block")
    if crossing // SUPER_BLOCK == first_block // 8:
        problems.append("the crossing is in the super-block of the window start")
    if len(detection.prepath_blocks) != HOLD_PREPATH_BLOCKS:
        problems.append(f"the pre-path check reads {len(detection.prepath_blocks)} blocks")
    if rise and walk != LOCAL_CAP:
        problems.append(f"the local-peak search stops {walk} samples after the crossing")
    if not rise and crossing != summary.peak_idx:
        problems.append(f"the crossing {crossing} is not the peak {summary.peak_idx}")
    return geometry, problems


def fp_word(first):
    """fp_result_t of the model's combined first path"""
    flags = FP_FLAGS.pack(no_credible=first.no_credible, wrapped=first.wrapped, sat=first.sat,
                          ovf=first.ovf)
    return FP_RESULT.unpack(FP_RESULT.pack(
        tag=first.tag, bw=first.bw, credible=first.credible, chain=first.chain,
        log2n=first.log2n, cross_idx=first.cross_idx, peak_idx=first.peak_idx,
        fp_pwr=first.fp_pwr, snr=first.snr, los_ratio=first.los_ratio,
        los_spacing=first.los_spacing, bexp=first.bexp, flags=flags,
        integrity=first.integrity))


def meas_word(tag, result):
    """meas_result_t of the model's measurement result"""
    flags = FP_FLAGS.pack(**result.flags)
    return MEAS_RESULT.unpack(MEAS_RESULT.pack(
        tag=tag, valid=result.valid, chain=result.chain, fp_pos=result.fp_pos,
        snr=result.snr, los_ratio=result.los_ratio, los_spacing=result.los_spacing,
        flags=flags, integrity=result.integrity))


def differences(seen, expected):
    return {name: (seen[name], value) for name, value in expected.items() if seen[name] != value}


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


class HoldProbe:
    """The power store's hold of the IFFT after each chain, and the detector's reads

    Each stretch with the store's input ready low is one chain. It is sampled
    every cycle only while ready is low, so the monitor stays cheap.
    """

    def __init__(self, env):
        self.env = env
        core = env.dut.dut.u_core
        self.store_in = core.cir_in
        self.store_rd = core.cir_rd
        self.chains = []  # dict per chain, in order

    def start(self):
        cocotb.start_soon(self._watch())

    async def _watch(self):
        clk = self.env.dut.clk
        store_in = self.store_in
        store_rd = self.store_rd
        while True:
            await FallingEdge(store_in.ready)
            await ReadOnly()
            cycle = self.env.clock.now()
            low = held = words = maxima = 0
            while not int(store_in.ready.value):
                low += 1
                held += int(store_in.valid.value)
                words += int(store_rd.pwr_rd_en.value)
                maxima += int(store_rd.bmax_rd_en.value)
                await RisingEdge(clk)
                await ReadOnly()
            self.chains.append(dict(cycle=cycle, low=low, held=held, words=words, maxima=maxima))
            self.env.log(f"chain hold {len(self.chains)} from cycle {cycle}: IFFT held {held} "
                         f"cycles, store input not ready for {low}, detector read {words} power "
                         f"words and {maxima} block maxima")


class ResultTap:
    """Every combined first path and measurement result, decoded by tag"""

    def __init__(self, env):
        self.env = env
        self.core = env.dut.dut.u_core
        self.first_path = {}  # tag -> fp_result_t fields
        self.result = {}  # tag -> meas_result_t fields

    def start(self):
        cocotb.start_soon(self._first_paths())
        cocotb.start_soon(self._results())

    async def _first_paths(self):
        handshake = self.core.fp_result
        while True:
            await RisingEdge(handshake.valid)
            await ReadOnly()
            fields = FP_RESULT.unpack(int(handshake.data.value))
            self.first_path[fields["tag"]] = fields

    async def _results(self):
        while True:
            await RisingEdge(self.env.dut.probe_result_fire)
            await ReadOnly()
            fields = MEAS_RESULT.unpack(int(self.core.meas_result.data.value))
            self.result[fields["tag"]] = fields


async def backlog_peak(env, tag, cycles):
    """Largest backlog level over the next cycles"""
    level = env.dut.dut.u_core.u_ingest.backlog_level
    peak = 0
    for _ in range(cycles):
        await RisingEdge(env.dut.clk)
        await ReadOnly()
        peak = max(peak, int(level.value))
    env.log(f"tag {tag}: backlog peaked at {peak} of {BACKLOG_DEPTH} entries")
    return peak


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


@cocotb.test()
async def top_perf_backlog_longest_hold(dut):
    """Backlog high-water mark at line rate with every chain at the detector's longest hold"""
    started = time.monotonic()
    env = Env(dut, seed())
    await env.start()
    probe = Probe(env)
    probe.start()
    config = longest_hold_config()
    await env.host.wait_sweep()
    await program(env.host, config)
    holds = HoldProbe(env)
    holds.start()
    taps = ResultTap(env)
    taps.start()

    # check the geometry of every chain in the model before sending anything
    model = exchtests.meas_config(config)
    tags = Tags(first=1)
    frames = []
    for index, channel_seed in enumerate(HOLD_SEEDS):
        rise = index % 2 == 0
        shape = "rise" if rise else "peak"
        tag = tags.take()
        channel = longest_hold_channel(channel_seed, rise)
        beats = [channel.beats(c) for c in range(CHAINS)]
        _, summaries, first = meas.detect(model, beats, 0, BW_160, tag)
        words = []
        for summary, detection in zip(summaries, first.chains):
            geometry, problems = hold_geometry(summary, detection, rise)
            words.append(geometry["words"])
            env.log(f"channel {channel_seed} ({shape}), chain {summary.chain}: window start "
                    f"{geometry['start']} in block {geometry['first_block']} (maximum "
                    f"{geometry['first_block_max']}, {geometry['inside_max']} inside the window, "
                    f"threshold {geometry['threshold']}), crossing {geometry['crossing']}, local "
                    f"peak {geometry['walk']} samples later, peak {summary.peak_idx}, "
                    f"{geometry['prepath']} pre-path blocks, {geometry['words']} power words "
                    f"to read")
            assert not problems, f"channel {channel_seed}, chain {summary.chain}: {problems}"
        result = meas.measure(model, beats, 0, BW_160, tag)
        frames.append(dict(tag=tag, seed=channel_seed, shape=shape, channel=channel,
                           first=fp_word(first), result=meas_word(tag, result), words=words))
        env.log(f"channel {channel_seed} ({shape}): model says "
                f"{'valid' if result.valid else 'invalid'}, chain {result.chain}, position "
                f"{result.fp_pos / 1024:.3f}, causes {result.integrity:#x}")

    names = [name for name in regs.COUNTER_NAMES if name.startswith("DROP_")]
    names += ["MEAS_DONE", "MEAS_INVALID"]
    before = {name: await env.host.counter(name) for name in names}

    # send the measurements a period apart, chains back to back
    span = CHAINS * len(channels.default_tones(1 << LOG2N))
    peaks = []
    base = env.clock.now() + 100
    for index, frame in enumerate(frames):
        tag = frame["tag"]
        start = base + index * PERIOD
        await env.clock.cycles(start - 20 - env.clock.now())
        await env.phy.rx_event(tag, BW_160, 0, CHAINS, 0, 0, 0)
        await env.phy.cfo(tag, frame["channel"].cfo_hz)
        await env.clock.cycles(start - 1 - env.clock.now())
        cocotb.start_soon(env.phy.measurement(tag, frame["channel"]))
        peaks.append(cocotb.start_soon(backlog_peak(env, tag, span + 1000)))
        env.log(f"measurement {index + 1} of {len(frames)}: tag {tag}, channel {frame['seed']} "
                f"({frame['shape']})")

    last_tag = frames[-1]["tag"]
    for _ in range(100):
        if last_tag in probe.result:
            break
        await env.clock.cycles(1000)
    await env.clock.cycles(100)
    after = {name: await env.host.counter(name) for name in names}
    delta = {name: after[name] - before[name] for name in names}
    env.log(f"counters over the run: {delta}")

    # print every measurement and chain, then check
    high = int(dut.dut.u_core.u_ingest.backlog_high.value)
    chains = holds.chains
    env.log(f"{len(chains)} chain holds seen for {len(frames)} measurements of {CHAINS} chains")
    wrong = []
    for index, frame in enumerate(frames):
        tag = frame["tag"]
        seen = chains[index * CHAINS:(index + 1) * CHAINS]
        env.log(f"tag {tag}: IFFT held {[hold['held'] for hold in seen]} cycles, store input "
                f"not ready for {[hold['low'] for hold in seen]}, power words read "
                f"{[hold['words'] for hold in seen]} (model geometry {frame['words']}), block "
                f"maxima read {[hold['maxima'] for hold in seen]}")
        peak = peaks[index].result() if peaks[index].done() else None
        if tag not in probe.result:
            env.log(f"tag {tag} (channel {frame['seed']}): no result, backlog peak {peak}")
            wrong.append(tag)
            continue
        env.log(f"tag {tag} (channel {frame['seed']}, {frame['shape']}): {probe.latency(tag)} "
                f"cycles, {'valid' if probe.result[tag][1] else 'invalid'}, model "
                f"{'valid' if frame['result']['valid'] else 'invalid'}, backlog peak {peak}")
        first_diff = "none seen"
        if tag in taps.first_path:
            first_diff = differences(taps.first_path[tag], frame["first"])
        result_diff = "none seen"
        if tag in taps.result:
            result_diff = differences(taps.result[tag], frame["result"])
        if first_diff or result_diff:
            env.log(f"tag {tag}: first path (seen, model) {first_diff}, result (seen, model) "
                    f"{result_diff}")
            wrong.append(tag)
    held = [hold["held"] for hold in chains]
    stalling = [hold["held"] for index, hold in enumerate(chains) if index % CHAINS != CHAINS - 1]
    env.log(f"longest hold {max(held) if held else 'none'} cycles (specification: about "
            f"{HOLD_BOUND}), longest between chains of one measurement "
            f"{max(stalling) if stalling else 'none'}")
    env.log(f"backlog high-water mark {high} of {BACKLOG_DEPTH} entries; test took "
            f"{time.monotonic() - started:.0f} s")

    for frame in frames:
        tag = frame["tag"]
        assert tag in probe.result, f"tag {tag} (channel {frame['seed']}): no result"
        assert probe.beat_span(tag) == span, \
            f"the chains of tag {tag} were not delivered back to back"
    dropped = {name: value for name, value in delta.items() if name.startswith("DROP_") and value}
    assert not dropped, f"measurements dropped: {dropped}"
    assert not wrong, f"tags without the model's result: {wrong}"
    expected_valid = sum(1 for frame in frames if frame["result"]["valid"])
    assert delta["MEAS_DONE"] == expected_valid, \
        f"{delta['MEAS_DONE']} valid results, model {expected_valid}"
    assert delta["MEAS_INVALID"] == len(frames) - expected_valid, \
        f"{delta['MEAS_INVALID']} invalid results, model {len(frames) - expected_valid}"
    assert len(chains) == len(frames) * CHAINS, f"{len(chains)} chain holds seen"
    most_words = max(hold["words"] for hold in chains)
    assert most_words <= SEARCH_WORDS, \
        f"the search read {most_words} power words, at most {SEARCH_WORDS}"
    assert high < BACKLOG_DEPTH, f"backlog reached {high} of {BACKLOG_DEPTH}"
    env.check_ports()
