import pytest

from swrmodel import exchange as ex


def test_tokens_skip_zero():
    assert ex.next_token(1) == 2
    assert ex.next_token(255) == 1


def test_classification():
    assert ex.classify(9, 9) == "duplicate"
    assert ex.classify(8, 9) == "stale"
    assert ex.classify(9 - 127, 9) == "stale"
    assert ex.classify(9 - 128, 9) == "out_of_order"
    assert ex.classify(10, 9) == "out_of_order"
    assert ex.classify(250, 3) == "stale"


def test_join_status_order():
    assert ex.join_status("MEAS_TX", "MEAS_DONE", 1, 1) == "XST_COMPLETE"
    assert ex.join_status("MEAS_TX", "MEAS_DONE", 1, 2) == "XST_TB_STEP"
    assert ex.join_status("MEAS_TX", "MEAS_INVALID", 1, 2) == "XST_INVALID"
    assert ex.join_status("MEAS_DONE", "MEAS_DONE", 1, 1) == "XST_INVALID"


def test_record_round_trip_and_scoreboard():
    tx = ex.Stamp("MEAS_TX", stamp=(1 << 48) - 7, epoch=3)
    rx = ex.Stamp("MEAS_DONE", stamp=11, epoch=3, snr=90, los_ratio=4, chain=1)
    fields = ex.responder_record(5, 17, tx, rx, retries=1, burst_seq=2)
    word = ex.XCHG_REC.pack(**fields)
    board = ex.Scoreboard()
    board.expect(fields)
    record = board.observe(word)
    assert record.status_name == "XST_COMPLETE"
    assert record.rtt() == 18
    board.check()
    board.observe(word)
    with pytest.raises(AssertionError):
        board.check()


def test_invalid_toa_carries_no_time():
    tx = ex.Stamp("MEAS_TX", stamp=100, epoch=0)
    rx = ex.Stamp("MEAS_INVALID", stamp=12345, epoch=0, snr=3)
    fields = ex.responder_record(1, 1, tx, rx)
    assert fields["status"] == ex.XST["XST_INVALID"]
    assert fields["t4"] == 0 and fields["toa_valid"] == 0 and fields["t1"] == 100
    assert fields["snr"] == 3


def test_missing_record_is_reported():
    board = ex.Scoreboard()
    board.expect(ex.failed_record(3, 4))
    with pytest.raises(AssertionError):
        board.check()


def test_timeout_record_keeps_tx_stamp():
    tx = ex.Stamp("MEAS_TX", stamp=4242, epoch=1)
    fields = ex.timeout_record(2, 9, tx, retries=1, burst_seq=3)
    assert fields["status"] == ex.XST["XST_TIMEOUT"]
    assert fields["t1"] == 4242 and fields["t4"] == 0 and fields["toa_valid"] == 0
    assert (fields["retries"], fields["burst_seq"]) == (1, 3)
    assert ex.timeout_record(2, 9)["t1"] == 0


def test_initiator_end_record_matches_joined_record():
    tx = ex.Stamp("MEAS_TX", stamp=77, epoch=2)
    rx = ex.Stamp("MEAS_DONE", stamp=55, epoch=2, snr=9, los_ratio=3, chain=1, integrity=2)
    joined = ex.initiator_record(4, 8, rx, tx, (1, 2), burst_seq=5, floor_flag=True)
    ended = ex.initiator_end_record(4, 8, "XST_COMPLETE", rx, tx, (1, 2), burst_seq=5,
                                    floor_flag=True)
    assert joined == ended
    partial = ex.initiator_end_record(4, 8, "XST_TIMEOUT", rx=None, tx=tx, follow_up=(1, 2))
    assert (partial["t1"], partial["t2"], partial["t3"], partial["t4"]) == (1, 0, 77, 2)
    assert partial["toa_valid"] == 0 and partial["snr"] == 0 and partial["integrity"] == 0
