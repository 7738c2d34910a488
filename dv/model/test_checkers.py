import pytest

from dv.model.checkers import (
    BURST_FIXED,
    BURST_INCR,
    BURST_WRAP,
    DMODE_PER_ID,
    DMODE_PER_PORT,
    DMODE_RELAXED,
    RESP_OKAY,
    RESP_SLVERR,
    WriteCheckers,
    split_burst,
)
from dv.model.flit import OP_GET_OWN, Msg
from dv.model.home import BRIDGE, HomeModel
from dv.model.test_home import Bridge, run

FULL = (1 << 32) - 1


def beat(value):
    return int.from_bytes(bytes([value]) * 32, "little")


def test_incr_burst_crossing_a_line_with_zero_strobes_writes_one_line():
    beats = [(beat(1), FULL), (beat(2), FULL), (beat(3), 0), (beat(4), 0)]
    pieces = split_burst(0x1000, 3, 5, BURST_INCR, beats)
    assert [(line, mask) for line, mask, _ in pieces] == [(0x1000, (1 << 64) - 1)]
    assert pieces[0][2] == bytes([1]) * 32 + bytes([2]) * 32


def test_unaligned_and_narrow_beats_follow_axi_lanes():
    # 4-byte beats starting at offset 6: the first beat covers bytes 6 and 7 only.
    beats = [(beat(0xA0 + n), FULL) for n in range(3)]
    (line, mask, data), = split_burst(0x2006, 2, 2, BURST_INCR, beats)
    assert line == 0x2000 and mask == 0b1111_1111_1100_0000
    assert data[6:8] == b"\xa0\xa0" and data[8:12] == b"\xa1" * 4 and data[12:16] == b"\xa2" * 4


def test_fixed_burst_merges_beats_and_later_strobes_win():
    beats = [(beat(1), 0xF), (beat(2), 0x3)]
    (line, mask, data), = split_burst(0x3020, 1, 5, BURST_FIXED, beats)
    assert line == 0x3000 and mask == 0xF << 32
    assert data[32:36] == b"\x02\x02\x01\x01"


def test_wrap_burst_inside_a_line_gives_two_pieces():
    beats = [(beat(n), FULL) for n in range(4)]
    pieces = split_burst(0x4010, 3, 3, BURST_WRAP, beats)
    assert [(line, mask) for line, mask, _ in pieces] == [(0x4000, 0xFFFF << 16), (0x4000, 0xFFFF)]


def full_line_beats(value):
    return [(beat(value), FULL), (beat(value + 1), FULL)]


def line_data(value):
    return bytes([value]) * 32 + bytes([value + 1]) * 32


def owned_bridge(home, lines):
    bridge = Bridge(home)
    for txn, line in enumerate(lines):
        home.send(BRIDGE, Msg(OP_GET_OWN, txn=txn, addr=line), 0)
    now = run(home, [bridge], 0, 100)
    bridge.now = now
    return bridge, now


def test_in_order_writes_pass_every_check():
    home = HomeModel()
    check = WriteCheckers(home)
    bridge, now = owned_bridge(home, [0x1000, 0x2000])
    check.write(now, 0, 3, 0x1000, 1, 5, BURST_INCR, full_line_beats(0x10), DMODE_PER_ID)
    check.write(now, 0, 3, 0x2000, 1, 5, BURST_INCR, full_line_beats(0x20), DMODE_PER_ID)
    bridge.write_line(0x1000, line_data(0x10), domain=3, seq=0)
    bridge.write_line(0x2000, line_data(0x20), domain=3, seq=1)
    now = run(home, [bridge], now, 100)
    check.b_response(now, 0, 3, RESP_OKAY)
    check.b_response(now, 0, 3, RESP_OKAY)
    check.check_idle(now)
    check.final()
    assert check.summary()["applied"] == 2


def test_reordered_writes_of_one_domain_are_reported():
    home = HomeModel()
    check = WriteCheckers(home)
    bridge, now = owned_bridge(home, [0x1000, 0x2000])
    check.write(now, 0, 0, 0x1000, 1, 5, BURST_INCR, full_line_beats(0x10), DMODE_PER_PORT)
    check.write(now, 0, 1, 0x2000, 1, 5, BURST_INCR, full_line_beats(0x20), DMODE_PER_PORT)
    bridge.write_line(0x2000, line_data(0x20), domain=0, seq=0)
    bridge.write_line(0x1000, line_data(0x10), domain=0, seq=1)
    now = run(home, [bridge], now, 100)
    check.b_response(now, 0, 0, RESP_OKAY)
    check.b_response(now, 0, 1, RESP_OKAY)
    with pytest.raises(AssertionError, match="became visible after the later"):
        check.final()


def test_relaxed_writes_may_reorder():
    home = HomeModel()
    check = WriteCheckers(home)
    bridge, now = owned_bridge(home, [0x1000, 0x2000])
    check.write(now, 0, 0, 0x1000, 1, 5, BURST_INCR, full_line_beats(0x10), DMODE_RELAXED)
    check.write(now, 0, 0, 0x2000, 1, 5, BURST_INCR, full_line_beats(0x20), DMODE_RELAXED)
    bridge.write_line(0x2000, line_data(0x20), domain=0, seq=9, ordered=False)
    bridge.write_line(0x1000, line_data(0x10), domain=0, seq=8, ordered=False)
    now = run(home, [bridge], now, 100)
    check.b_response(now, 0, 0, RESP_OKAY)
    check.b_response(now, 0, 0, RESP_OKAY)
    check.final()


def test_early_b_missing_line_and_corrupt_data_are_reported():
    home = HomeModel()
    check = WriteCheckers(home)
    bridge, now = owned_bridge(home, [0x1000, 0x2000])
    check.write(now, 0, 5, 0x1000, 1, 5, BURST_INCR, full_line_beats(0x10), DMODE_PER_ID)
    check.b_response(now, 0, 5, RESP_OKAY)
    assert "before line 0x1000" in check.errors[0]
    check.write(now, 0, 6, 0x2000, 1, 5, BURST_INCR, full_line_beats(0x20), DMODE_PER_ID)
    bridge.write_line(0x2000, line_data(0x21), domain=6, seq=0)
    run(home, [bridge], now, 100)
    with pytest.raises(AssertionError, match="matches no outstanding AXI write"):
        check.final()


def test_lost_line_before_a_later_visible_line_is_reported_unless_answered_first():
    home = HomeModel()
    check = WriteCheckers(home)
    bridge, now = owned_bridge(home, [0x2000])
    check.write(now, 0, 2, 0x1000, 1, 5, BURST_INCR, full_line_beats(0x10), DMODE_PER_ID)
    check.b_response(now + 1, 0, 2, RESP_SLVERR)
    check.write(now + 2, 0, 2, 0x2000, 1, 5, BURST_INCR, full_line_beats(0x20), DMODE_PER_ID)
    bridge.write_line(0x2000, line_data(0x20), domain=2, seq=0)
    now = run(home, [bridge], now, 100)
    check.b_response(now, 0, 2, RESP_OKAY)
    check.final()

    home = HomeModel()
    check = WriteCheckers(home)
    bridge, now = owned_bridge(home, [0x2000])
    check.write(now, 0, 2, 0x1000, 1, 5, BURST_INCR, full_line_beats(0x10), DMODE_PER_ID)
    check.write(now + 2, 0, 2, 0x2000, 1, 5, BURST_INCR, full_line_beats(0x20), DMODE_PER_ID)
    bridge.write_line(0x2000, line_data(0x20), domain=2, seq=0)
    now = run(home, [bridge], now, 100)
    check.b_response(now, 0, 2, RESP_SLVERR)
    check.b_response(now, 0, 2, RESP_OKAY)
    with pytest.raises(AssertionError, match="while the earlier line 0x1000"):
        check.final()


def test_merged_back_to_back_writes_match_one_write_line():
    home = HomeModel()
    check = WriteCheckers(home)
    bridge, now = owned_bridge(home, [0x1000])
    check.write(now, 0, 1, 0x1000, 0, 5, BURST_INCR, [(beat(0x31), FULL)], DMODE_PER_ID)
    check.write(now, 0, 1, 0x1020, 0, 5, BURST_INCR, [(beat(0x32), FULL)], DMODE_PER_ID)
    bridge.write_line(0x1000, bytes([0x31]) * 32 + bytes([0x32]) * 32, domain=1, seq=0)
    now = run(home, [bridge], now, 100)
    check.b_response(now, 0, 1, RESP_OKAY)
    check.b_response(now, 0, 1, RESP_OKAY)
    check.final()


def test_ownership_left_at_idle_is_reported():
    home = HomeModel()
    check = WriteCheckers(home)
    _, now = owned_bridge(home, [0x1000])
    check.check_idle(now)
    assert "still owns 1 lines" in check.errors[0]


def test_sequence_gap_in_an_ordered_domain_is_reported():
    home = HomeModel()
    check = WriteCheckers(home)
    bridge, now = owned_bridge(home, [0x1000, 0x2000])
    check.write(now, 0, 4, 0x1000, 1, 5, BURST_INCR, full_line_beats(0x10), DMODE_PER_ID)
    check.write(now, 0, 4, 0x2000, 1, 5, BURST_INCR, full_line_beats(0x20), DMODE_PER_ID)
    bridge.write_line(0x1000, line_data(0x10), domain=4, seq=7)
    bridge.write_line(0x2000, line_data(0x20), domain=4, seq=9)
    now = run(home, [bridge], now, 100)
    check.b_response(now, 0, 4, RESP_OKAY)
    check.b_response(now, 0, 4, RESP_OKAY)
    with pytest.raises(AssertionError, match="seq 9 follows 7"):
        check.final()


def test_unwritten_line_before_a_reset_is_not_merged_into_a_later_write():
    home = HomeModel()
    check = WriteCheckers(home)
    bridge, now = owned_bridge(home, [0x1000])
    check.write(now, 0, 7, 0x1000, 1, 5, BURST_INCR, full_line_beats(0x10), DMODE_PER_ID)
    check.b_response(now + 1, 0, 7, RESP_SLVERR)
    check.reset(now + 2)
    check.write(now + 10, 0, 7, 0x1000, 1, 5, BURST_INCR, full_line_beats(0x20), DMODE_PER_ID)
    bridge.now = now + 20
    bridge.write_line(0x1000, line_data(0x20), domain=7, seq=0)
    now = run(home, [bridge], now + 20, 100)
    check.b_response(now, 0, 7, RESP_OKAY)
    check.final()
    assert check.summary()["applied"] == 1
