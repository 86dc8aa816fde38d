"""One measurement end to end: ingest, IFFT, CIR, detection, refinement, ToA"""

from dataclasses import dataclass

from . import cir, ingest
from . import ifft as ifft_model
from .timebase import toa


@dataclass
class MeasConfig:
    tone_map: ingest.ToneMap
    det: dict  # noise_k, peak_f, window, precursor, min_snr
    tail_start: int
    tail_log2len: int
    rx_cal: list
    refine_enable: bool = True
    fit_tol: int = 8
    path_thresh: int = 0
    pulse: list = None


@dataclass
class MeasResult:
    valid: bool
    chain: int = 0
    fp_pos: int = 0  # samples, FP_FRAC_W fraction bits, in the best chain's frame
    snr: int = 0
    los_ratio: int = 0
    los_spacing: int = 0
    flags: dict = None
    first_path: object = None
    chains: list = None
    integrity: int = 0  # causes 1 to 3 of the combined first path


def cir_of_chain(samples, log2n):
    """IFFT of one ingest block; returns (natural-order samples, bexp, ovf)"""
    return ifft_model.transform(samples, log2n)


def detect(config, chain_beats, toff, bw, tag=0):
    """Ingest, IFFT, power and detection: the combined first path"""
    tone_map = config.tone_map
    log2n = tone_map.log2n
    path = ingest.ingest(tone_map, chain_beats, toff)
    summaries = []
    for index, chain in enumerate(path.chains):
        output, bexp, ovf = cir_of_chain(chain.samples, log2n)
        summaries.append(cir.summarize(output, log2n, config.tail_start, config.tail_log2len,
                                       tag=tag, bw=bw, chain=index,
                                       last_chain=index == len(path.chains) - 1, bexp=bexp,
                                       sat=chain.sat, ovf=ovf))
    first = cir.detect_measurement(summaries, config.det, config.rx_cal)
    return path, summaries, first


def measure(config, chain_beats, toff, bw, tag=0):
    """Measurement result of the chains of one frame, as the time base gets it"""
    from . import refine as refine_model

    path, _, first = detect(config, chain_beats, toff, bw, tag)
    flags = dict(no_credible=first.no_credible, wrapped=first.wrapped, sat=first.sat,
                 ovf=first.ovf, fit_reject=False, fit_fallback=False)
    if not first.credible:
        return MeasResult(False, flags=flags, first_path=first, chains=path.chains)
    position = refine_model.refine(config, path, first, bw)
    flags.update(position.flags)
    return MeasResult(position.valid, chain=position.chain, fp_pos=position.fp_pos,
                      snr=first.snr, los_ratio=first.los_ratio, los_spacing=first.los_spacing,
                      flags=flags, first_path=first, chains=path.chains,
                      integrity=first.integrity)


def arrival(result, t_base, coarse, bw, rx_cal):
    """ToA of a valid result, from the event's base time"""
    return toa(t_base, 0, coarse, result.fp_pos, bw, rx_cal[4 * result.chain + bw])
