import pytest

from swrmodel import accuracy, channels


@pytest.mark.parametrize("chains", [4, 2])
def test_target_seeds_meet_the_accuracy_target(chains):
    result = accuracy.run(channels.TARGET_SEEDS, accuracy.locate_refined, chains,
                          log=lambda text: None)
    print(f"{chains} chains: RMS {result['rms_ns']:.3f} ns, "
          f"95th percentile {result['p95_ns']:.3f} ns, {result['misses']} invalid")
    assert result["count"] == 60
    assert result["rms_ns"] <= accuracy.RMS_TARGET_NS
    assert result["p95_ns"] <= accuracy.P95_TARGET_NS
