"""First-path accuracy of a top over the seeded channel set

Each channel of the set is the response of one responder exchange. Channel
n of the target set (n from 0 to 59) is drawn from seed 1000 + n alone, and
channel n of the development set from seed n (0 to 199). The seed gives the
paths, noise, CFO and the RX event's coarse index, timing offset and phase,
so the set is the same on every run whatever the block's timing. The
session's exchanges take the channels in the order of its requests. The scoreboard
checks every record against the model bit for bit, and the error is the
model's arrival time minus the true direct-path time. With the default
integrity thresholds no record may carry a cause: the flagged results are
reported per cause from the model and from the counters. Set ACCURACY_SEEDS
to "target" (default) or "development", ACCURACY_CHAINS to 4 (AP-full,
default) or 2 (AP-lite), and ACCURACY_COUNT to run only the first channels
of the set.
"""

import os

import cocotb

import tb  # noqa: F401  (puts the model on the path)
from swrmodel import channels
from swrmodel import integrity as integ
from swrmodel.accuracy import summarize
from tb import exchtests, regs, sessions
from tb.config import program, standard_map
from tb.env import Env
from tb.peer import ResponderPeer

TS_PS = 12500
BW_80 = 2
TAPER = 160
MAX_BURST = 32


def accuracy_config():
    config = exchtests.exchange_config(10)
    config.maps = {}
    config.pulses = {}
    config.add_map(0, standard_map(10, taper=TAPER))
    config.tx_cal = [0] * 16
    config.rx_cal = [0] * 16
    config.detector.window = 64
    config.detector.precursor = 64
    config.detector.tail_start = 512
    config.detector.tail_log2len = 8
    return config


@cocotb.test()
async def test_accuracy_top(dut):
    """RMS and 95th percentile of the first-path error against the targets"""
    which = os.environ.get("ACCURACY_SEEDS", "target")
    seeds = list(channels.TARGET_SEEDS if which == "target" else channels.DEVELOPMENT_SEEDS)
    seeds = seeds[:int(os.environ.get("ACCURACY_COUNT", len(seeds)))]
    chains = int(os.environ.get("ACCURACY_CHAINS", "4"))

    # bursts back to back of equal length, because a burst holds at most 32 exchanges
    bursts = -(-len(seeds) // MAX_BURST)
    per_burst = len(seeds) // bursts
    seeds = seeds[:per_burst * bursts]
    env = Env(dut, int(cocotb.RANDOM_SEED))
    await env.start()
    config = accuracy_config()
    await env.host.wait_sweep()
    await program(env.host, config)

    # build every channel before the run, so none depends on the exchange timing
    channel_list = channels.accuracy_set(seeds, chains=chains)
    env.log(f"channel set fingerprint {channels.fingerprint(channel_list)}")
    order = {}
    errors = []
    invalid = []
    flagged = {name: [] for name in integ.CAUSE_NAMES}
    model = exchtests.predictor(config, BW_80)

    def channel_for(request):
        index = order.setdefault((request.session, request.token), len(order))
        channel = channel_list[index]
        channel.extra["seed"] = channel.seed
        env.log(f"channel {index}: seed {channel.seed}, coarse {channel.coarse}, "
                f"offset {channel.toff}, phase {channel.rx_phase} ps")
        return channel

    def predict(channel, rx_event, t_base, epoch):
        stamp = model(channel, rx_event, t_base, epoch)
        seed = channel.extra["seed"]
        for name in integ.names(stamp.causes):
            flagged[name].append(seed)
            env.log(f"seed {seed}: flagged {name}")
        if stamp.status != "MEAS_DONE":
            invalid.append(seed)
            env.log(f"seed {seed}: invalid")
            return stamp
        delay = rx_event.coarse + channel.first_path_delay - rx_event.toff / 1024
        true_ps = t_base + round(delay * TS_PS)
        error = ((stamp.stamp - true_ps + (1 << 47)) % (1 << 48)) - (1 << 47)
        errors.append(error / 1000)
        env.log(f"seed {seed}: error {errors[-1]:+.3f} ns")
        return stamp

    peer = ResponderPeer(env, config, predict, channel_for, BW_80, seed=env.seed,
                         ack=lambda request: 0)
    peer.start()
    await env.host.start_ring()
    context = dict(num_bursts=bursts, burst_period=1)
    peer.add_session(0, sessions.Session(exchanges=per_burst, **context))
    await sessions.responder(env.host, 0, exchanges=per_burst, **context)
    env.log(f"{len(seeds)} channels in {bursts} bursts of {per_burst}")
    await env.host.write32(regs.CTRL, regs.CTRL_INGEST | regs.CTRL_REFINE | regs.CTRL_XCHG)
    for _ in range(200 * len(seeds)):
        await env.clock.cycles(500)
        for word in await env.host.collect():
            peer.scoreboard.observe(word)
        if peer.scoreboard.matched >= len(seeds) and not peer.scoreboard.expected:
            break
    for task in peer.tasks:
        if not task.done():
            task.cancel()
    peer.scoreboard.check()
    summary = summarize(errors, len(invalid))
    env.log(f"{which} seeds, {chains} chains: {summary['count']} channels, {summary['misses']} invalid, "
            f"RMS {summary['rms_ns']:.3f} ns, 95th percentile {summary['p95_ns']:.3f} ns")
    counts = {name: len(found) for name, found in flagged.items()}
    counters = {name: await env.host.counter(name) for name in regs.INTEG_COUNTERS}
    env.log(f"flagged results per cause: model {counts}, counters {counters}")
    for name, found in flagged.items():
        if found:
            env.log(f"{name} flagged on seeds {found}")
    assert summary["count"] == len(seeds), "not every channel was measured"
    assert summary["passed"], "accuracy target missed"
    assert not any(counts.values()), f"integrity checks fired in the model: {counts}"
    assert not any(counters.values()), f"integrity counters are not zero: {counters}"
