from swrmodel.sched import SessionModel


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
