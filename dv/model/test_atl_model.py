import re
from pathlib import Path

import pytest

from atl_defs import BURST_FIXED, BURST_WRAP, DestState, ErrCode, Header, MsgType, RspStatus, Verdict, message_beats
from atl_model import Config, ModelError, RequesterModel, timeout_window

PACKAGE = Path(__file__).resolve().parents[2] / "rtl" / "pkg" / "atl_pkg.sv"


def make_model(**config):
    model = RequesterModel(Config(aperture_base=0x40_0000_0000, window_shift=30, src_node=7, **config))
    for window in range(4):
        model.write_map(window, True, 100 + window)
    model.write_session(3)
    return model


def request_header(model, request, tag, gen):
    mtype = MsgType.WR_REQ if request.write else MsgType.RD_REQ
    return Header(mtype=mtype, tag=tag, gen=gen, session=model.cfg.session, src=model.cfg.src_node,
                  dst=request.dest, tclass=request.tclass, len=request.axlen, addr=request.offset)


def response_header(model, request, status=RspStatus.OKAY, **changes):
    mtype = MsgType.WR_RSP if request.write else MsgType.RD_RSP
    header = Header(mtype=mtype, tag=request.tag, gen=request.gen, session=model.cfg.session,
                    src=request.dest, dst=model.cfg.src_node, len=request.axlen, status=status)
    return header.with_fields(**changes)


def test_header_bit_positions():
    header = Header(mtype=MsgType.RD_RSP, tag=0x1AB, gen=0xC, session=0x5, src=0x2F1, dst=0x13,
                    tclass=2, len=3, status=1, marker=2, prot=5, addr=0xDEAD_BEEF_0000_0040)
    word = header.pack()
    assert word & 0x7 == 4
    assert (word >> 3) & 0x1FF == 0x1AB
    assert (word >> 12) & 0xF == 0xC
    assert (word >> 20) & 0x3FF == 0x2F1
    assert (word >> 64) == 0xDEAD_BEEF_0000_0040
    assert Header.unpack(word) == header


def test_message_beats():
    assert message_beats(Header(mtype=MsgType.RD_REQ, len=3)) == 0
    assert message_beats(Header(mtype=MsgType.WR_REQ, len=2)) == 3
    assert message_beats(Header(mtype=MsgType.RD_RSP, len=3)) == 4
    assert message_beats(Header(mtype=MsgType.RD_RSP, len=3, status=RspStatus.SLVERR)) == 1


def test_codes_match_package():
    text = PACKAGE.read_text()
    for code in ErrCode:
        found = re.search(rf"ERR_{code.name}\s*=\s*4'd(\d+)", text)
        assert found and int(found.group(1)) == code.value, code.name
    for mtype in MsgType:
        name = {"DRAIN_MARKER": "DRAIN_MARKER", "DRAIN_ANSWER": "DRAIN_ANSWER"}.get(mtype.name, mtype.name)
        found = re.search(rf"MSG_{name}\s*=\s*3'd(\d+)", text)
        assert found and int(found.group(1)) == mtype.value, mtype.name


@pytest.mark.parametrize("axlen,size,burst,addr,ok", [
    (0, 6, 1, 0x0, True),
    (3, 6, 1, 0xF00, True),
    (3, 6, 1, 0xF40, False),
    (4, 6, 1, 0x0, False),
    (63, 6, 1, 0x0, False),
    (0, 5, 1, 0x0, False),
    (1, 6, BURST_WRAP, 0x0, False),
    (0, 6, BURST_FIXED, 0x0, False),
    (0, 6, 1, 0x20, False),
])
def test_supported(axlen, size, burst, addr, ok):
    assert RequesterModel.supported(axlen, size, burst, addr) == ok


def test_decode_example():
    model = make_model()
    assert model.decode(0x40_8000_0040) == (102, 0x40)
    assert model.decode(0x3F_FFFF_FFC0) is None
    assert model.decode(0x40_0000_0000 + (1024 << 30)) is None
    model.write_map(2, False, 0)
    assert model.decode(0x40_8000_0040) is None


def test_read_lifecycle_and_generation():
    model = make_model()
    request = model.accept(False, 5, 0x40_0000_1000, 1, cycle=10)
    assert request.link
    model.on_transmit(request_header(model, request, 9, 1), [], 20)
    data = [0x11, 0x22]
    assert model.on_response(response_header(model, request), data, 100) == {Verdict.CLAIM}
    done = model.on_completion(False, 5, ErrCode.NONE, 0, data, 110)
    assert done is request

    again = model.accept(False, 5, 0x40_0000_2000, 0, cycle=120)
    with pytest.raises(ModelError, match="generation"):
        model.on_transmit(request_header(model, again, 9, 1), [], 130)


def test_tag_reuse_while_busy_is_caught():
    model = make_model()
    first = model.accept(False, 1, 0x40_0000_0000, 0, cycle=0)
    second = model.accept(False, 2, 0x40_0000_0040, 0, cycle=0)
    model.on_transmit(request_header(model, first, 4, 1), [], 5)
    with pytest.raises(ModelError, match="reused"):
        model.on_transmit(request_header(model, second, 4, 2), [], 6)


def test_wrong_data_is_caught():
    model = make_model()
    request = model.accept(False, 1, 0x40_0000_0000, 0, cycle=0)
    model.on_transmit(request_header(model, request, 0, 1), [], 5)
    model.on_response(response_header(model, request), [0xAA], 50)
    with pytest.raises(ModelError, match="data"):
        model.on_completion(False, 1, ErrCode.NONE, 0, [0xBB], 60)


def test_per_id_order():
    model = make_model()
    first = model.accept(True, 3, 0x40_0000_0000, 0, cycle=0, wdata=[1], wstrb=[(1 << 64) - 1])
    second = model.accept(True, 3, 0x40_0000_0040, 0, cycle=1, wdata=[2], wstrb=[(1 << 64) - 1])
    model.on_transmit(request_header(model, first, 0, 1), [(1, (1 << 64) - 1)], 5)
    model.on_transmit(request_header(model, second, 1, 1), [(2, (1 << 64) - 1)], 6)
    model.on_response(response_header(model, second), [0], 40)
    model.on_response(response_header(model, first, status=RspStatus.SLVERR), [0], 41)
    with pytest.raises(ModelError, match="expected REMOTE_SLVERR"):
        model.on_completion(True, 3, ErrCode.NONE, 0, [], 50)


def test_stale_duplicate_and_session():
    model = make_model()
    request = model.accept(False, 1, 0x40_0000_0000, 0, cycle=0)
    model.on_transmit(request_header(model, request, 0, 1), [], 5)
    assert model.on_response(response_header(model, request, gen=0), [0], 20) == {Verdict.STALE}
    assert model.on_response(response_header(model, request, session=4), [0], 21) == {Verdict.STALE}
    assert model.on_response(response_header(model, request, src=5), [0], 22) == {Verdict.MALFORMED}
    assert model.on_response(response_header(model, request), [0], 23) == {Verdict.CLAIM}
    assert model.on_response(response_header(model, request), [0], 24) == {Verdict.DUPLICATE}
    model.on_completion(False, 1, ErrCode.NONE, 0, [0], 30)
    assert model.on_response(response_header(model, request), [0], 35) == {Verdict.DUPLICATE, Verdict.STALE}
    assert model.counters["rsp_stale"].low == 2 and model.counters["rsp_stale"].high == 3


def test_timeout_quarantine_and_late_release():
    model = make_model(timebase_div=1, epoch_ticks=[105] * 4)
    request = model.accept(True, 1, 0x40_0000_0000, 0, cycle=0, wdata=[5], wstrb=[1])
    model.on_transmit(request_header(model, request, 0, 1), [(5, 1)], 3)
    with pytest.raises(ModelError, match="WRITE_UNKNOWN|expected"):
        model.on_completion(True, 1, ErrCode.WRITE_UNKNOWN, 2, [], 1000)

    model = make_model(timebase_div=1, epoch_ticks=[105] * 4)
    request = model.accept(True, 1, 0x40_0000_0000, 0, cycle=0, wdata=[5], wstrb=[1])
    model.on_transmit(request_header(model, request, 0, 1), [(5, 1)], 3)
    model.on_completion(True, 1, ErrCode.WRITE_UNKNOWN, 2, [], 3600)
    assert model.tags_in_use() == [0]
    late = response_header(model, request)
    assert model.on_response(late, [0], 5000) == {Verdict.LATE}
    assert model.tags_in_use() == []


def test_timeout_not_before_allocation_plus_t():
    model = make_model(timebase_div=1, epoch_ticks=[105] * 4)
    request = model.accept(False, 1, 0x40_0000_0000, 0, cycle=100)
    model.on_transmit(request_header(model, request, 0, 1), [], 112)
    with pytest.raises(ModelError, match="READ_TIMEOUT"):
        model.on_completion(False, 1, ErrCode.READ_TIMEOUT, 2, [0], 100 + 3360 + 5)

    model = make_model(timebase_div=1, epoch_ticks=[105] * 4)
    request = model.accept(False, 1, 0x40_0000_0000, 0, cycle=100)
    model.on_transmit(request_header(model, request, 0, 1), [], 112)
    model.on_completion(False, 1, ErrCode.READ_TIMEOUT, 2, [0], 100 + 3360 + 6)


def test_racing_response_allows_either_outcome():
    model = make_model(timebase_div=1, epoch_ticks=[105] * 4)
    request = model.accept(False, 1, 0x40_0000_0000, 0, cycle=0)
    model.on_transmit(request_header(model, request, 0, 1), [], 3)
    verdicts = model.on_response(response_header(model, request), [7], 3400)
    assert verdicts == {Verdict.CLAIM, Verdict.LATE}
    model.on_completion(False, 1, ErrCode.READ_TIMEOUT, 2, [0], 3700)
    assert model.tags_in_use() == []


def test_local_completions():
    model = make_model()
    unsupported = model.accept(True, 9, 0x40_0000_0000, 63, cycle=0)
    decode = model.accept(False, 9, 0x40, 0, cycle=1)
    assert unsupported.local_codes == {ErrCode.UNSUPPORTED}
    assert decode.local_codes == {ErrCode.DECODE}
    model.force_fail(100, 2)
    failed = model.accept(False, 9, 0x40_0000_0000, 0, cycle=3)
    assert failed.local_codes == {ErrCode.DEST_FAILED}
    model.on_completion(True, 9, ErrCode.UNSUPPORTED, 2, [], 10)
    model.on_completion(False, 9, ErrCode.DECODE, 3, [0], 10)
    with pytest.raises(ModelError, match="resp"):
        model.on_completion(False, 9, ErrCode.DEST_FAILED, 3, [0], 11)


def test_timeout_window_numbers():
    config = Config(timebase_div=1, epoch_ticks=[105] * 4)
    assert timeout_window(config, 0) == (3360, 4200)


def test_all_tags_quarantined():
    model = make_model(fail_threshold=16, suspect_threshold=16)
    for tag in range(512):
        request = model.accept(False, tag % 256, 0x40_0000_0000 + 0x40 * tag, 0, cycle=tag)
        model.on_transmit(request_header(model, request, tag, 1), [], tag + 5)
    for tag in range(512):
        model.on_completion(False, tag % 256, ErrCode.READ_TIMEOUT, 2, [0], 5000 + tag)
    assert model.quarantined_count() == 512
    refused = model.accept(False, 1, 0x40_0000_0000, 0, cycle=6000)
    assert refused.local_codes == {ErrCode.TAGS_QUARANTINED}


def test_zero_thresholds_are_never_reached():
    model = make_model(fail_threshold=0, suspect_threshold=0)
    for _ in range(20):
        model.add_strike(0, 10)
    assert model.dests[0].strikes == 15
    assert model.dests[0].state == DestState.HEALTHY

    model = make_model(fail_threshold=3, suspect_threshold=0)
    model.add_strike(0, 10)
    model.add_strike(0, 11)
    assert model.dests[0].state == DestState.HEALTHY
    model.add_strike(0, 12)
    assert model.dests[0].state == DestState.FAILED


def test_response_beats_must_fit():
    model = make_model()
    read = model.accept(False, 1, 0x40_0000_0000, 0, cycle=0)
    long_read = model.accept(False, 2, 0x40_0000_1000, 3, cycle=0)
    write = model.accept(True, 3, 0x40_0000_2000, 0, cycle=1, wdata=[1], wstrb=[(1 << 64) - 1])
    model.on_transmit(request_header(model, read, 0, 1), [], 5)
    model.on_transmit(request_header(model, long_read, 1, 1), [], 6)
    model.on_transmit(request_header(model, write, 2, 1), [(1, (1 << 64) - 1)], 7)

    # OKAY takes len+1 beats and the request's len, an error or a write response one beat
    assert model.on_response(response_header(model, read), [0, 0, 0], 20) == {Verdict.MALFORMED}
    for status in (RspStatus.SLVERR, RspStatus.DECERR, RspStatus.TIMEOUT):
        assert model.on_response(response_header(model, read, status=status), [0] * 4, 21) == {Verdict.MALFORMED}
    assert model.on_response(response_header(model, long_read), [0, 0], 22) == {Verdict.MALFORMED}
    assert model.on_response(response_header(model, long_read), [0] * 5, 23) == {Verdict.MALFORMED}
    assert model.on_response(response_header(model, long_read, len=1), [0, 0], 24) == {Verdict.MALFORMED}
    assert model.on_response(response_header(model, write), [0] * 4, 25) == {Verdict.MALFORMED}
    assert model.counters["rsp_malformed"].low == 8

    assert model.on_response(response_header(model, read), [0x5A], 30) == {Verdict.CLAIM}
    assert model.on_response(response_header(model, long_read, status=RspStatus.SLVERR), [0], 31) == {Verdict.CLAIM}
    assert model.on_response(response_header(model, write), [0], 32) == {Verdict.CLAIM}
    model.on_completion(False, 1, ErrCode.NONE, 0, [0x5A], 40)
    model.on_completion(False, 2, ErrCode.REMOTE_SLVERR, 2, [0] * 4, 41)
    model.on_completion(True, 3, ErrCode.NONE, 0, [], 42)


def test_outcome_rows_apply_from_the_top():
    model = make_model(timebase_div=1, epoch_ticks=[105] * 4)
    request = model.accept(False, 1, 0x40_0000_0000, 0, cycle=0)
    model.on_transmit(request_header(model, request, 0, 1), [], 3)

    # An unknown type is malformed before anything else is looked at
    unknown = response_header(model, request, gen=0).with_fields(mtype=MsgType.RD_REQ)
    assert model.on_response(unknown, [0], 10) == {Verdict.MALFORMED}

    # A tag never allocated, with its generation and the session, is a duplicate
    never = Header(mtype=MsgType.WR_RSP, tag=511, gen=0, session=model.cfg.session, src=100,
                   dst=model.cfg.src_node)
    assert model.on_response(never, [0], 11) == {Verdict.DUPLICATE}

    # A quarantined tag is late from its own source whatever the type and length
    model.on_completion(False, 1, ErrCode.READ_TIMEOUT, 2, [0], 3600)
    misfit = response_header(model, request, mtype=MsgType.WR_RSP)
    assert model.on_response(misfit.with_fields(src=5), [0], 4000) == {Verdict.MALFORMED}
    assert model.on_response(response_header(model, request), [0] * 5, 4001) == {Verdict.MALFORMED}
    assert model.on_response(misfit, [0, 0, 0], 4002) == {Verdict.LATE}
    assert model.tags_in_use() == []
