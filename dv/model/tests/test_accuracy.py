import pytest

from swrmodel import accuracy, channels


@pytest.fixture(scope="module")
def target_runs():
    return {chains: accuracy.run(channels.TARGET_SEEDS, accuracy.locate_refined, chains,
                                 log=lambda text: None)
            for chains in (4, 2)}


@pytest.mark.parametrize("chains", [4, 2])
def test_target_seeds_meet_the_accuracy_target(target_runs, chains):
    result = target_runs[chains]
    print(f"{chains} chains: RMS {result['rms_ns']:.3f} ns, "
          f"95th percentile {result['p95_ns']:.3f} ns, {result['misses']} invalid")
    assert result["count"] == 60
    assert result["rms_ns"] <= accuracy.RMS_TARGET_NS
    assert result["p95_ns"] <= accuracy.P95_TARGET_NS


@pytest.mark.parametrize("chains", [4, 2])
def test_target_seeds_raise_no_integrity_cause(target_runs, chains):
    flagged = target_runs[chains]["flagged"]
    assert not flagged, f"flagged seeds {flagged}"


def test_error_follows_the_timing_offset():
    channel = channels.accuracy_channel(1000)
    true_position = round((channel.first_path_delay - 100 / 1024) * 1024)
    assert abs(accuracy.error_ns(true_position, channel, 100)) < 0.01
