import pytest

from swrmodel import exchange as ex
from swrmodel.burst import InitiatorBurst

SESSION = 3


def rx_stamp(token):
    return ex.Stamp("MEAS_DONE", stamp=1000 + token, epoch=0, snr=40, los_ratio=2, chain=1)


def tx_stamp(token):
    return ex.Stamp("MEAS_TX", stamp=5000 + token, epoch=0)


def follow_up(token):
    return (token, 90_000 + token, 95_000 + token)


def join(burst, token, rx=True, tx=True):
    """Acknowledge a peer frame and answer the claims that are asked for"""
    if tx:
        burst.ack(token)
        burst.answer_tx(token, tx_stamp(token))
    if rx:
        burst.answer_rx(token, rx_stamp(token))


def status_of(record):
    return {v: k for k, v in ex.XST.items()}[record["status"]]


def test_exchange_completes_with_its_follow_up():
    burst = InitiatorBurst(SESSION, 4, burst_seq=7)
    assert burst.frame(1) == "opened"
    join(burst, 1)
    assert burst.outcomes == [1] and not burst.records
    assert burst.frame(2, follow_up(1)) == "opened"
    record = burst.records[0]
    assert status_of(record) == "XST_COMPLETE"
    assert (record["t1"], record["t2"], record["t3"], record["t4"]) == (90_001, 1001, 5001, 95_001)
    assert record["burst_seq"] == 7 and record["role"] == 1


def test_unfollowed_older_ends_no_report():
    burst = InitiatorBurst(SESSION, 4)
    for token in (1, 2):
        assert burst.frame(token) == "opened"
        join(burst, token)
    assert burst.frame(3) == "waits"
    record = burst.records[0]
    assert record["token"] == 1 and status_of(record) == "XST_NO_REPORT"
    assert record["t1"] == 0 and record["t4"] == 0 and record["t2"] == 1001
    burst.deliver(1)
    assert burst.lanes[0].token == 3 and burst.waiting is None


def test_followed_older_is_not_dropped():
    burst = InitiatorBurst(SESSION, 4)
    assert burst.frame(1) == "opened"
    assert burst.frame(2, follow_up(1)) == "opened"
    assert burst.frame(3) == "waits"
    assert not burst.records and burst.waiting == 3
    with pytest.raises(AssertionError):
        burst.frame(4)

    # its joins answer, so it ends COMPLETE with all four stamps
    join(burst, 1)
    record = burst.records[0]
    assert record["token"] == 1 and status_of(record) == "XST_COMPLETE"
    assert (record["t1"], record["t2"], record["t3"], record["t4"]) == (90_001, 1001, 5001, 95_001)
    assert burst.waiting == 3
    burst.deliver(1)
    assert burst.waiting is None and burst.lanes[0].token == 3
    assert [x.token for x in burst.open] == [2, 3]


def test_followed_older_times_out():
    burst = InitiatorBurst(SESSION, 4)
    burst.frame(1)
    burst.answer_rx(1, rx_stamp(1))
    burst.frame(2, follow_up(1))
    assert burst.frame(3) == "waits"

    # the exchange timeout runs out before our acknowledgment's answer
    burst.timeout(1)
    record = burst.records[0]
    assert status_of(record) == "XST_TIMEOUT"
    assert (record["t1"], record["t2"], record["t3"], record["t4"]) == (90_001, 1001, 0, 95_001)
    assert record["toa_valid"] == 1 and record["snr"] == 40
    assert burst.outcomes == [1]
    burst.deliver(1)
    assert burst.lanes[0].token == 3


def test_newer_exchange_ending_first_frees_its_lane():
    burst = InitiatorBurst(SESSION, 4)
    burst.frame(1)
    burst.frame(2, follow_up(1))
    join(burst, 2)
    assert burst.frame(3, follow_up(2)) == "waits"
    assert [r["token"] for r in burst.records] == [2]
    burst.deliver(2)
    assert burst.lanes[1].token == 3 and [x.token for x in burst.open] == [1, 3]


def test_secondary_taken_beside_ended_primary():
    burst = InitiatorBurst(SESSION, 4)
    burst.frame(1)
    join(burst, 1)
    burst.timeout(1)
    assert status_of(burst.records[0]) == "XST_NO_REPORT"

    # the primary still holds its undelivered exchange, so the frame takes the secondary
    assert burst.frame(2) == "opened"
    assert burst.lanes[1].token == 2


def test_primary_first_when_both_qualify():
    burst = InitiatorBurst(SESSION, 4)
    assert burst.frame(1) == "opened"
    assert burst.lanes[0].token == 1 and burst.lanes[1] is None


def test_waiting_frame_takes_first_delivered_lane():
    burst = InitiatorBurst(SESSION, 4)
    burst.frame(1)
    burst.frame(2)
    burst.timeout(1)
    burst.timeout(2)
    assert [status_of(r) for r in burst.records] == ["XST_TIMEOUT"] * 2
    assert burst.frame(3) == "waits"

    # the secondary is delivered first, and the frame takes it
    burst.deliver(2)
    assert burst.waiting is None and burst.lanes[1].token == 3


def test_close_waits_for_the_waiting_frame():
    burst = InitiatorBurst(SESSION, 4)
    burst.frame(1)
    burst.frame(2, follow_up(1))
    burst.frame(3)
    assert burst.close() is False and not burst.closed
    join(burst, 1)
    burst.deliver(1)
    assert burst.closed and [x.token for x in burst.open] == [2, 3]
    for token in (2, 3):
        burst.timeout(token)
        burst.deliver(token)
    assert burst.burst_end


def test_kept_ack_goes_to_the_waiting_frame():
    burst = InitiatorBurst(SESSION, 4)
    burst.frame(1)
    burst.frame(2, follow_up(1))
    burst.frame(3)
    burst.ack(3)
    assert burst.kept == [3]
    join(burst, 1)
    burst.deliver(1)
    assert burst.lanes[0].acked and burst.kept == []


def test_follow_up_matching_nothing_is_classified():
    burst = InitiatorBurst(SESSION, 4)
    burst.frame(1)
    burst.timeout(1)
    burst.frame(2, follow_up(1))
    assert burst.counters["duplicate"] == 1
    assert status_of(burst.records[0]) == "XST_TIMEOUT"
