"""Measurement path cases checked record for record"""

import numpy as np

from swrmodel import channels
from swrmodel import exchange as ex
from swrmodel import measure as meas

from .exchtests import exchange_config, meas_config, run_responders

LOG2N = 6
QUIET_RMS = 16  # LSB per component, every CIR power word of 64 points rounds to 0
RESET_MIN_SNR = 0x1B


def quiet_channel(rms, seed, chains=2):
    """Tones of rms LSB per component on every chain, all zero when rms is 0"""
    n_fft = 1 << LOG2N
    bins = channels.default_tones(n_fft)
    shape = (chains, len(bins))
    rng = np.random.default_rng(seed)
    if rms:
        values = rng.normal(0.0, rms, shape) + 1j * rng.normal(0.0, rms, shape)
    else:
        values = np.zeros(shape, dtype=complex)
    i, q, sat = channels.quantize(values, 1.0)
    return channels.Channel(bw_mhz=20, n_fft=n_fft, bins=bins, paths=[[] for _ in range(chains)],
                            clean=np.zeros(shape, dtype=complex), noisy=values, i=i, q=q,
                            sat=sat, snr_db=None, seed=seed)


def all_power_zero(config, channel):
    """True when the model's CIR power is 0 at every sample of every chain"""
    beats = [channel.beats(c) for c in range(channel.chains)]
    _, summaries, _ = meas.detect(meas_config(config), beats, 0, 0)
    return all(summary.peak_pwr == 0 for summary in summaries)


async def undetectable(env, rms, refine):
    """Every power word 0: an invalid record and no time, whatever the refinement does"""
    programmed = []

    def adjust(config):
        # the reset minimum SNR lets a spurious crossing at power 0 through
        config.detector.min_snr = RESET_MIN_SNR
        config.refine = refine
        config.fit_tol = 255
        programmed.append(config)

    def channel_for(request):
        channel = quiet_channel(rms, (env.seed << 8) ^ request.token)
        assert all_power_zero(programmed[0], channel), "the model's CIR power is not all zero"
        return channel

    env.log(f"tones of {rms} LSB rms, refinement {'on, fit_tol 255' if refine else 'off'}")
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
    await undetectable(env, 0, refine=False)


async def zero_tones_fit(env):
    await undetectable(env, 0, refine=True)


async def quiet_noise_fallback(env):
    await undetectable(env, QUIET_RMS, refine=False)


async def quiet_noise_fit(env):
    await undetectable(env, QUIET_RMS, refine=True)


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
