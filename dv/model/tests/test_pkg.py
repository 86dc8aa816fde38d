from swrmodel import pkg


def test_record_layouts():
    record = pkg.struct("xchg_rec_t")
    assert record.width == pkg.P["REC_W"]
    assert record.fields["rtype"].lsb == 0
    assert record.fields["burst_seq"].lsb + 16 == 256
    word = record.pack(rtype=1, session=5, token=9, t1=(1 << 48) - 1)
    fields = record.unpack(word)
    assert fields["rtype"] == 1 and fields["session"] == 5 and fields["token"] == 9
    assert fields["t1"] == (1 << 48) - 1 and fields["t2"] == 0


def test_signed_members_read_back_signed():
    summary = pkg.struct("summary_rec_t")
    word = summary.pack(rtt_min=-5, rtt_mean=-7)
    fields = summary.unpack(word)
    assert fields["rtt_min"] == -5 and fields["rtt_mean"] == -7


def test_enums():
    assert pkg.enum("xchg_status_e")["XST_TB_STEP"] == 6
    assert pkg.enum("meas_status_e")["MEAS_DROP_INCMP"] == 10
    assert pkg.P["FP_W"] == pkg.P["IDX_W"] + 2 + pkg.P["FP_FRAC_W"]
