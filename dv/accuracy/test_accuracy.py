"""First-path accuracy of the refinement over the seeded channel set

The refinement runs in RTL on zoom blocks and crossings formed in NumPy
(floating-point IFFT and detector), so this measures the fit and its
fixed-point arithmetic, not the whole measurement path. Set ACCURACY_SEEDS
to "target" (default) or "development" and ACCURACY_CHAINS to 4 or 2.
"""

import os
import random
import sys

import cocotb

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "tests", "refine_unit"))

from refine_stim import accuracy_case  # noqa: E402
from swrmodel import channels  # noqa: E402
from swrmodel.accuracy import summarize  # noqa: E402
from test_refine_unit import Measurement, check_fitted, load_table, run, setup  # noqa: E402


@cocotb.test()
async def test_accuracy(dut):
    """RMS and 95th percentile of the first-path error against the targets"""
    which = os.environ.get("ACCURACY_SEEDS", "target")
    chains = int(os.environ.get("ACCURACY_CHAINS", "4"))
    seeds = channels.TARGET_SEEDS if which == "target" else channels.DEVELOPMENT_SEEDS
    await setup(dut)
    errors = []
    misses = 0
    fit_cycles = []
    loaded = False
    for seed in seeds:
        tone_map, blocks, combined, best, delay = accuracy_case(seed, chains)
        if not loaded:
            await load_table(dut, tone_map.words, 2)
            loaded = True
        meas = Measurement(tone_map, blocks, cross=combined["cross"], peak=combined["peak"],
                           best_chain=best, map_index=2)
        result, _, cycles = await run(dut, meas, rng=random.Random(seed), backpressure=0.0)
        check_fitted(dut, meas, result, label=f"seed {seed}")
        fit_cycles.append(cycles)
        if result["ok"]:
            errors.append((result["fp_pos"] / 1024 - delay) * 12.5)
            dut._log.info("seed %d: error %+.3f ns, fit %d cycles", seed, errors[-1], cycles)
        else:
            misses += 1
            dut._log.info("seed %d: invalid, fit %d cycles", seed, cycles)
    summary = summarize(errors, misses)
    valid = [abs(e) for e in errors]
    rms_valid = (sum(e * e for e in valid) / len(valid)) ** 0.5 if valid else float("inf")
    dut._log.info("%s seeds, %d chains: %d channels, %d invalid, RMS %.3f ns "
                  "(%.3f ns over valid results), 95th percentile %.3f ns, "
                  "fit cycles mean %d, max %d", which, chains, summary["count"], misses,
                  summary["rms_ns"], rms_valid, summary["p95_ns"],
                  sum(fit_cycles) // len(fit_cycles), max(fit_cycles))
    assert summary["passed"], "accuracy target missed"
