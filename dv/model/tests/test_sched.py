from swrmodel.sched import FU_DIFF_LIMIT, SessionModel, kept_follow_up
from swrmodel.timebase import TS_MOD


def test_tokens_follow_ups_and_bursts():
    model = SessionModel(3, exchanges=2, retry_limit=1, num_bursts=2, format=7)
    model.start()
    first = model.request()
    assert (first.token, first.fu_valid, first.burst_seq) == (1, 0, 1)
    model.outcome_next((1, 100, 200))
    second = model.request()
    assert (second.token, second.fu_valid, second.fu_t1, second.burst_seq) == (2, 1, 100, 1)
    model.outcome_retry()
    resend = model.request()
    assert resend.token == 3 and resend.retry and resend.fu_t1 == 100 and resend.retries_left == 0
    model.outcome_next(None)
    third = model.request()
    assert third.burst_seq == 2 and third.fu_valid == 0
    model.outcome_next((4, 1, 2))
    model.request()
    model.outcome_next(None)
    assert not model.running


def test_tokens_skip_zero_and_survive_abort():
    model = SessionModel(1, exchanges=300, num_bursts=0)
    model.start()
    for _ in range(255):
        model.request()
        model.outcome_next()
    assert model.token == 255
    model.abort()
    model.start()
    assert model.request().token == 1


def follow_up_after(t1, t4):
    model = SessionModel(2, exchanges=3)
    model.start()
    model.request()
    model.outcome_next((1, t1, t4))
    return model.request()


def test_follow_up_kept_below_the_turnaround_limit():
    t1 = 0x1234_5678_9ABC
    request = follow_up_after(t1, t1 + FU_DIFF_LIMIT - 1)
    assert (request.fu_valid, request.fu_token) == (1, 1)
    assert (request.fu_t1, request.fu_t4) == (t1, t1 + FU_DIFF_LIMIT - 1)


def test_follow_up_dropped_at_and_over_the_limit():
    t1 = 0x0000_0010_0000
    for difference in (FU_DIFF_LIMIT, FU_DIFF_LIMIT + 1, 1 << 47, TS_MOD - 1):
        request = follow_up_after(t1, (t1 + difference) % TS_MOD)
        fields = (request.fu_valid, request.fu_token, request.fu_t1, request.fu_t4)
        assert fields == (0, 0, 0, 0), f"difference {difference:#x}: {fields}"


def test_follow_up_limit_across_the_wrap():
    t1 = TS_MOD - 1000
    kept = follow_up_after(t1, FU_DIFF_LIMIT - 1001)
    assert kept.fu_valid and kept.fu_t4 == FU_DIFF_LIMIT - 1001
    assert not follow_up_after(t1, FU_DIFF_LIMIT - 1000).fu_valid
    # a t4 before t1 is a modular turnaround near 2^48
    assert not follow_up_after(5000, 4000).fu_valid


def test_kept_follow_up_rule():
    assert kept_follow_up(None) is None
    assert kept_follow_up((7, 100, 200)) == (7, 100, 200)
    assert kept_follow_up((7, 100, 100 + FU_DIFF_LIMIT)) is None
