"""Measurement path cases checked record for record"""

import numpy as np

from swrmodel import channels, cir
from swrmodel import exchange as ex
from swrmodel import measure as meas
from swrmodel import refine
from swrmodel.ingest import ToneMap
from swrmodel.integrity import Thresholds

from . import regs
from .config import DetectorConfig
from .exchtests import meas_config, run_responders

LOG2N = 6
QUIET_RMS = 16  # LSB per component, every CIR power word of 64 points rounds to 0
RESET_MIN_SNR = regs.RESET_VALUES[regs.DET_MIN_SNR]


def quiet_channel(rms, seed, chains=2, log2n=LOG2N, bw=0, bins=None):
    """Tones of rms LSB per component on every chain, all zero when rms is 0"""
    n_fft = 1 << log2n
    bins = channels.default_tones(n_fft) if bins is None else np.asarray(bins, dtype=np.int64)
    shape = (chains, len(bins))
    rng = np.random.default_rng(seed)
    if rms:
        values = rng.normal(0.0, rms, shape) + 1j * rng.normal(0.0, rms, shape)
    else:
        values = np.zeros(shape, dtype=complex)
    i, q, sat = channels.quantize(values, 1.0)
    channel = channels.Channel(bw_mhz=channels.BW_MHZ[bw], n_fft=n_fft, bins=bins,
                               paths=[[] for _ in range(chains)],
                               clean=np.zeros(shape, dtype=complex), noisy=values, i=i, q=q,
                               sat=sat, snr_db=None, seed=seed)
    channel.coarse = 8
    channel.toff = 0
    channel.rx_phase = int(rng.integers(2352))
    return channel


def all_power_zero(config, channel):
    """True when the model's CIR power is 0 at every sample of every chain"""
    beats = [channel.beats(c) for c in range(channel.chains)]
    _, summaries, _ = meas.detect(meas_config(config), beats, 0, 0)
    return all(summary.peak_pwr == 0 for summary in summaries)


async def undetectable(env, rms, fit):
    """Every power word 0: an invalid record and no time, whatever the refinement does"""
    programmed = []

    def adjust(config):
        # leave the threshold's floor of 1 as the only guard against a crossing at power 0
        config.detector.noise_k = 0
        config.detector.min_snr = 0
        config.refine = fit
        config.fit_tol = 255
        programmed.append(config)

    def channel_for(request):
        channel = quiet_channel(rms, (env.seed << 8) ^ request.token)
        assert all_power_zero(programmed[0], channel), "the model's CIR power is not all zero"
        return channel

    env.log(f"tones of {rms} LSB rms, refinement {'on, fit_tol 255' if fit else 'off'}")
    _, records = await run_responders(env, [3], exchanges=2, log2n=LOG2N,
                                      channel_for=channel_for, adjust=adjust)
    exchanges = [record for record in records if isinstance(record, ex.Record)]
    assert len(exchanges) == 2, f"{len(exchanges)} exchange records"
    for record in exchanges:
        env.log(f"token {record.token}: {record.status_name}, toa_valid {record.toa_valid}, "
                f"t4 {record.t4:#x}, snr {record.snr}")
        assert record.status == ex.XST["XST_INVALID"], f"status {record.status_name}"
        assert record.toa_valid == 0 and record.t4 == 0, "an undetectable path gave a time"


async def zero_tones_fallback(env):
    await undetectable(env, 0, fit=False)


async def zero_tones_fit(env):
    await undetectable(env, 0, fit=True)


async def quiet_noise_fallback(env):
    await undetectable(env, QUIET_RMS, fit=False)


async def quiet_noise_fit(env):
    await undetectable(env, QUIET_RMS, fit=True)


# Noise alone about 57 dB under full scale, and the detector registers at reset
NOISE_RMS = 45
RESET_DETECTOR = dict(noise_k=regs.RESET_VALUES[regs.DET_NOISE_K],
                      peak_f=regs.RESET_VALUES[regs.DET_PEAK_F],
                      window=regs.RESET_VALUES[regs.DET_WINDOW] & 0x7FF,
                      precursor=(regs.RESET_VALUES[regs.DET_WINDOW] >> 16) & 0x7FF,
                      min_snr=RESET_MIN_SNR,
                      tail_start=regs.RESET_VALUES[regs.CIR_TAIL] & 0x7FF,
                      tail_log2len=(regs.RESET_VALUES[regs.CIR_TAIL] >> 16) & 0xF)
DRAWS_PER_REQUEST = 3000
# 10 dB, the refinement study's minimum SNR: noise over a tail floor under one LSB clears it
# when the floor is taken as summed, so the floor of one LSB must reject the chain
LOW_MIN_SNR = 27


def reset_detection(summary, floor_min=cir.FLOOR_MIN, min_snr=RESET_MIN_SNR):
    """The model's detection of one chain at the reset detector registers but min_snr"""
    det = RESET_DETECTOR
    return cir.detect_chain(summary, det["noise_k"], det["peak_f"], det["window"],
                            det["precursor"], min_snr, [0] * 16, floor_min=floor_min)


def crosses_raw_floor(summary):
    """True when the chain's tail floor is under one power LSB and a crossing clears
    LOW_MIN_SNR over that floor as summed, without the detector's floor of one LSB"""
    return summary.noise_pwr < cir.FLOOR_MIN and \
        reset_detection(summary, floor_min=0, min_snr=LOW_MIN_SNR).credible


def crosses_over_one_lsb(summary):
    """True when the chain's tail floor is one power LSB or more and a sample crosses the
    noise threshold, so that only the SNR test can reject the chain"""
    return summary.noise_pwr >= cir.FLOOR_MIN and reset_detection(summary, min_snr=0).found


def noise_draw(env, request, config, rms, chains, log2n, bw, bins, keep, limit):
    """The first of limit draws of noise alone that has a chain keep() holds for"""
    model = meas_config(config)
    for draw in range(limit):
        seed = (env.seed << 40) | (request.token << 20) | draw
        channel = quiet_channel(rms, seed, chains, log2n, bw, bins)
        beats = [channel.beats(c) for c in range(chains)]
        _, summaries, _ = meas.detect(model, beats, channel.toff, bw)
        hits = [s for s in summaries if keep(s)]
        if hits:
            env.log(f"token {request.token}: {rms} LSB rms, draw {draw}, floors "
                    f"{[s.noise_pwr for s in summaries]}; chains {[s.chain for s in hits]} kept, "
                    f"snr {[reset_detection(s, min_snr=0).snr for s in hits]}")
            return channel
    raise AssertionError(f"token {request.token}: no draw of {limit} at {rms} LSB rms is kept")


async def noise_records(env, log2n, bw, chains, tone_map, fit, exchanges, channel_for, cal=0,
                        min_snr=RESET_MIN_SNR):
    """Responder exchanges of noise alone with the detector registers at reset but min_snr:
    every record invalid, and no time. cal is the largest calibration in ps."""
    programmed = []
    rng = np.random.default_rng(env.seed)

    def adjust(config):
        config.detector = DetectorConfig(**dict(RESET_DETECTOR, min_snr=min_snr))
        config.detector_at_reset = True
        if tone_map is not None:
            config.maps.clear()
            config.pulses.clear()
            config.add_map(0, tone_map)
        config.refine = fit
        if fit:
            config.fit_tol = 255
        config.tx_cal = rng.integers(-cal, cal + 1, 16).tolist()
        config.rx_cal = rng.integers(-cal, cal + 1, 16).tolist()
        programmed.append(config)

    env.log(f"{1 << log2n} points, bandwidth code {bw}, {chains} chains, "
            f"refinement {'on, fit_tol 255' if fit else 'off'}")
    _, records = await run_responders(env, [6], exchanges=exchanges, log2n=log2n, bw=bw,
                                      chains=chains,
                                      taper=0 if tone_map is None else tone_map.taper,
                                      channel_for=lambda request: channel_for(request, programmed[0]),
                                      adjust=adjust, limit=400000 << max(0, log2n - 6),
                                      collect_every=500 << max(0, log2n - 6))
    results = [record for record in records if isinstance(record, ex.Record)]
    assert len(results) == exchanges, f"{len(results)} exchange records"
    for record in results:
        assert record.status == ex.XST["XST_INVALID"] and record.toa_valid == 0 \
            and record.t4 == 0, \
            f"token {record.token}: {record.status_name}, toa_valid {record.toa_valid}, " \
            f"t4 {record.t4:#x}, snr {record.snr}, chain {record.toa_chain}"


async def noise_alone(env, log2n, bw, chains, bins=None, taper=0, fit=True, exchanges=12):
    """Tones of noise alone and a min_snr of LOW_MIN_SNR: every record invalid, with each
    draw a chain whose tail floor is under one LSB and has a crossing that clears min_snr
    over it"""
    tone_map = None if bins is None else ToneMap.from_bins(log2n, take=bins, taper=taper)

    def channel_for(request, config):
        return noise_draw(env, request, config, NOISE_RMS, chains, log2n, bw, bins,
                          crosses_raw_floor, DRAWS_PER_REQUEST)

    env.log(f"noise of {NOISE_RMS} LSB rms, min_snr {LOW_MIN_SNR}")
    await noise_records(env, log2n, bw, chains, tone_map, fit, exchanges, channel_for,
                        min_snr=LOW_MIN_SNR)


async def noise_alone_20mhz(env):
    await noise_alone(env, 6, 0, 2, bins=range(-26, 27), taper=4, fit=False)


async def noise_alone_80mhz(env):
    await noise_alone(env, 6, 2, 4, bins=[b for b in range(-27, 28) if b])


async def noise_alone_160mhz(env):
    await noise_alone(env, 6, 3, 3)


async def noise_alone_1024(env):
    await noise_alone(env, 10, 2, 2, exchanges=3)


async def noise_alone_2048(env):
    await noise_alone(env, 11, 2, 2, exchanges=3)


# Noise over floors of one power LSB and more, on the largest map of each build: tones 3 to
# 1000 on each side at 2048 points, and tones 3 to 500 with the five DC tones nulled at 1024
FLOOR_MAPS = {11: dict(take=[b for b in range(-1000, 1001) if abs(b) >= 3], taper=48),
              10: dict(take=[b for b in range(-500, 501) if abs(b) >= 3], null=range(-2, 3),
                       taper=32)}
FLOOR_DRAWS = 20000
FLOOR_CAL = 1000


async def noise_over_floor(env, log2n, bw, fit, levels):
    """Tones of noise alone at one level of LSB rms per exchange: every record invalid, with
    each draw a chain whose floor is one LSB or more and whose noise crosses the threshold"""
    tone_map = ToneMap.from_bins(log2n, **FLOOR_MAPS[log2n])
    chains = 4 if env.full else 2
    bins = tone_map.delivered_bins()

    def channel_for(request, config):
        rms = levels[request.token % len(levels)]
        return noise_draw(env, request, config, rms, chains, log2n, bw, bins,
                          crosses_over_one_lsb, FLOOR_DRAWS)

    await noise_records(env, log2n, bw, chains, tone_map, fit, len(levels), channel_for,
                        cal=FLOOR_CAL)


async def noise_floor_2048_20mhz(env):
    await noise_over_floor(env, 11, 0, False, (240, 1000))


async def noise_floor_2048_160mhz(env):
    await noise_over_floor(env, 11, 3, False, (1000, 300))


async def noise_floor_2048_fit(env):
    await noise_over_floor(env, 11, 0, True, (1000, 190))


async def noise_floor_1024_40mhz(env):
    await noise_over_floor(env, 10, 1, False, (150, 240))


async def noise_floor_1024_80mhz(env):
    await noise_over_floor(env, 10, 2, True, (240, 150))


# Bandwidth code, RX calibration of chain 0 (chain 1 takes the negative), true delay
CALIBRATION_CASES = {3: (20000, 7.0), 2: (30000, 6.3)}


def skewed_channel(bw, cal, delay, seed):
    """One path whose chain 0 shows late and chain 1 early by its calibration, chain 1 stronger"""
    ts = channels.SAMPLE_PERIOD_PS[bw]
    paths = [[channels.Path(delay + cal / ts, 1.0 + 0j)],
             [channels.Path(delay - cal / ts, complex(3.0 * np.exp(1j)))]]
    rng = np.random.default_rng(seed)
    channel = channels.make_channel(paths, n_fft=1 << LOG2N, bw_mhz=channels.BW_MHZ[bw],
                                    bins=channels.default_tones(1 << LOG2N), snr_db=30.0,
                                    rng=rng)
    channel.coarse = 8
    channel.toff = 0
    channel.rx_phase = int(rng.integers(2352))
    return channel


async def calibration_offset(env, bw):
    """A large calibration difference moves the fit's window into the stronger chain's frame"""
    cal, delay = CALIBRATION_CASES[bw]
    seen = []

    def adjust(config):
        config.rx_cal = [0] * 16
        config.rx_cal[bw] = cal
        config.rx_cal[4 + bw] = -cal

    def channel_for(request):
        return skewed_channel(bw, cal, delay, (env.seed << 8) ^ request.token)

    def observe(channel, rx_event, result):
        seen.append(result)

    env.log(f"bandwidth code {bw}, RX_CAL {cal} ps on chain 0 and {-cal} ps on chain 1")
    await run_responders(env, [2], exchanges=2, log2n=LOG2N, bw=bw, channel_for=channel_for,
                         adjust=adjust, observe=observe)
    assert len(seen) == 2, f"{len(seen)} measurements predicted"
    for result in seen:
        env.log(f"model: detector chain {result.first_path.chain}, fit chain {result.chain}, "
                f"valid {int(result.valid)}, position {result.fp_pos}")
        assert result.first_path.chain == 0 and result.chain == 1, \
            "the case does not put the detector on chain 0 and the fit on chain 1"


async def calibration_offset_bw3(env):
    await calibration_offset(env, 3)


async def calibration_offset_bw2(env):
    await calibration_offset(env, 2)


# Scan tie: one path on one chain, placed 1/8 sample before sample 0 by the
# timing offset, so the fine response is real and peaks at fine point 63
TIE_AMPLITUDE = 2000
TIE_TOFF = 128
TIE_WINDOW = 5


def tie_channel():
    n_fft = 1 << LOG2N
    bins = channels.default_tones(n_fft)
    values = np.full((1, len(bins)), TIE_AMPLITUDE, dtype=complex)
    i, q, sat = channels.quantize(values, 1.0)
    channel = channels.Channel(bw_mhz=20, n_fft=n_fft, bins=bins,
                               paths=[[channels.Path(-TIE_TOFF / 1024, 1.0 + 0j)]],
                               clean=values, noisy=values, i=i, q=q, sat=sat, snr_db=None)
    channel.coarse = 10
    channel.toff = TIE_TOFF
    channel.rx_phase = 0
    return channel


def solve_pulse(fine, path):
    """Pulse table whose copy of path cancels the residual at every scan point and at point 1

    Point 3 is left with a large residual, so a local fit that starts at scan
    point 2 climbs to it while one that starts at point 1 stays on a zero.
    """
    amplitude = path.a[0]
    assert path.a[1] == 0 and path.tau % 128 == 0, f"first path {path} is not real on a fine point"
    centre = path.tau >> 7
    pulse = [0] * refine.PULSE_VALUES
    pulse[0] = 16384
    for f in list(range(2, refine.FINE_POINTS, 4)) + [1]:
        index = abs(f - centre)
        assert 0 < index < 64 and fine[f][1] == 0, f"fine point {f} cannot be cancelled"
        # smallest P with (a * P + 8192) >> 14 equal to the fine value
        low = 16384 * fine[f][0] - 8192
        value = -((-low) // amplitude)
        assert (amplitude * value + 8192) >> 14 == fine[f][0], f"no pulse value for point {f}"
        pulse[index] = value
    pulse[centre - 3] = 16384
    return pulse


def tie_setup(config):
    """Detector, fit and pulse settings of the scan tie, from the model's zoom"""
    config.detector.window = TIE_WINDOW
    config.detector.noise_k = 0
    config.detector.peak_f = 0
    config.detector.min_snr = 0
    config.fit_tol = 255
    config.integrity = Thresholds(enable=0)
    model = meas_config(config)
    channel = tie_channel()
    path, _, first = meas.detect(model, [channel.beats(0)], TIE_TOFF, 0)
    assert first.credible, "the tie channel has no credible first path"
    base = first.cross_idx - 4
    fine, _, _ = refine.zoom(path.best, LOG2N, base)
    fit = refine.Fit(fine, config.pulses[0])
    first_path = fit.local(fit.scan())
    config.pulses[0] = solve_pulse(fine, first_path)
    return fine, base, first_path


async def scan_tie(env):
    """A later scan over a residual of zero at every scan point takes fine point 2"""
    seen = []
    single = []

    def adjust(config):
        fine, base, first_path = tie_setup(config)
        fit = refine.Fit(fine, config.pulses[0])
        fit.paths = [first_path]
        fit._refresh()

        # check that the path holds through its re-estimation and the next scan ties
        held = fit.local((first_path.tau + 64) >> 7, exclude=0)
        assert held == first_path, f"the first path moves to {held}"
        powers = [fit.residual(f)[1] for f in range(2, refine.FINE_POINTS, 4)]
        assert not any(powers) and fit.residual(1)[1] == 0, "the later scan does not tie at zero"
        single.append(base * 1024 + first_path.tau)
        env.log(f"first path at tau {first_path.tau}, the later scan ties at zero, "
                f"pulse table {config.pulses[0][:8]} ...")

    def observe(channel, rx_event, result):
        seen.append(result)

    await run_responders(env, [1], exchanges=2, log2n=LOG2N, chains=1,
                         channel_for=lambda request: tie_channel(), adjust=adjust,
                         observe=observe)
    assert len(seen) == 2, f"{len(seen)} measurements predicted"
    for result in seen:
        env.log(f"model: valid {int(result.valid)}, position {result.fp_pos}, "
                f"first path alone at {single[0]}")
        assert result.valid and result.fp_pos < single[0], \
            "the model's later scan found no earlier path"
