import random

from dv.model import bridge as bm
from dv.model.checkers import split_burst


def random_shape(rng):
    while True:
        burst = rng.choice((bm.FIXED, bm.INCR, bm.WRAP))
        size = rng.randrange(6)
        length = rng.choice((2, 4, 8, 16)) if burst == bm.WRAP else rng.randint(1, 16 if burst == bm.FIXED else 40)
        addr = rng.randrange(1 << 20)
        if burst == bm.WRAP:
            addr -= addr % (1 << size)
        if bm.burst_is_legal(addr, length, size, burst, 32):
            return addr, length, size, burst


def test_pieces_match_the_checkers_split():
    rng = random.Random(5)
    for _ in range(3000):
        addr, length, size, burst = random_shape(rng)
        wdata = [(rng.getrandbits(256), rng.getrandbits(32) if rng.random() < 0.7 else 0) for _ in range(length)]
        model = bm.BridgeModel()
        expect = model.write(0, 1, addr, length, size, burst, wdata)
        ours = [(line.line, line.mask, line.data) for line in expect.lines]
        theirs = [(line, mask, bytes(data)) for line, mask, data in split_burst(addr, length - 1, size, burst, wdata)]
        assert len(ours) == len(theirs), (hex(addr), length, size, burst)
        for (line, mask, data), (line2, mask2, data2) in zip(ours, theirs):
            assert line == line2 and mask == mask2
            assert all(data[i] == data2[i] for i in range(64) if (mask >> i) & 1)


def test_wrap_inside_one_line_gives_two_pieces():
    beats = bm.burst_beats(0x1008, 4, 2, bm.WRAP, 32)
    assert [beat.addr for beat in beats] == [0x1008, 0x100C, 0x1000, 0x1004]
    assert [piece.beats for piece in bm.split_pieces(beats, bm.WRAP)] == [[0, 1], [2, 3]]


def test_unaligned_first_beat_lanes():
    beats = bm.burst_beats(0x1003, 3, 2, bm.INCR, 32)
    assert [(beat.low, beat.high) for beat in beats] == [(3, 3), (4, 7), (8, 11)]


def test_window_translation_and_miss():
    model = bm.BridgeModel()
    model.set_window(0, 0, bm.Window(en=True, size_log2=20, base=0, target=0))
    model.set_window(0, 1, bm.Window(en=True, size_log2=16, base=0x100, target=0x3000))
    model.apply()
    assert model.translate(0, 0x10_1234) == 0x300_1234
    assert model.translate(0, 0x8_0040) == 0x8_0040
    assert model.translate(0, 0x20_0000) is None
    expect = model.write(0, 5, 0x20_0000, 1, 5, bm.INCR, [(0, 0xFFFFFFFF)])
    assert expect.resp == {bm.DECERR} and 5 in model.failed
    later = model.write(0, 5, 0x1000, 1, 5, bm.INCR, [(0, 0xFFFFFFFF)])
    assert later.resp == {bm.SLVERR} and not later.lines
    empty = model.write(0, 5, 0x1000, 2, 5, bm.INCR, [(0, 0), (0, 0)])
    assert empty.resp == {bm.OKAY} and not empty.lines


def test_w_parity_keeps_earlier_lines():
    model = bm.BridgeModel()
    wdata = [(i, 0xFFFFFFFF) for i in range(8)]
    expect = model.write(0, 3, 0x4000, 8, 5, bm.INCR, wdata, w_par_beat=6)
    assert expect.resp == {bm.SLVERR}
    assert [line.line for line in expect.lines] == [0x4000, 0x4040, 0x4080]


def test_read_pieces():
    model = bm.BridgeModel()
    expect = model.read(0, 1, 0x1020, 4, 5, bm.INCR)
    assert expect.piece_ends == [0, 2, 3]
    fixed = model.read(0, 1, 0x1000, 16, 0, bm.FIXED)
    assert fixed.piece_ends == [15]
    model.set_window(0, 0, bm.Window(en=True, size_log2=12, base=0, target=0))
    model.apply()
    miss = model.read(0, 1, 0x8000, 100, 5, bm.INCR)
    assert miss.resp == {bm.DECERR} and miss.piece_ends == [63, 99]


def test_wlast_disagreement_drops_the_rest_of_the_port():
    model = bm.BridgeModel()
    wdata = [(i, 0xFFFFFFFF) for i in range(8)]
    early = model.write(0, 3, 0x4000, 8, 5, bm.INCR, wdata, wlast_beat=5)
    assert early.resp == {bm.SLVERR} and early.faults == [bm.FC_WLAST]
    assert [line.line for line in early.lines] == [0x4000, 0x4040]
    assert model.state == bm.STATE_FLUSH and 3 in model.failed
    model.enter_safe()
    model.resume()
    model.clear_failed([3])
    later = model.write(0, 4, 0x5000, 2, 5, bm.INCR, wdata[:2], wlast_beat=0)
    assert later.resp == {bm.SLVERR} and not later.lines and not later.faults
    assert 4 in model.failed and model.state == bm.STATE_RUN
    model.reset()
    missing = model.write(0, 5, 0x6000, 4, 5, bm.INCR, wdata[:4], wlast_beat=4)
    assert missing.resp == {bm.SLVERR} and missing.faults == [bm.FC_WLAST]
    assert [line.line for line in missing.lines] == [0x6000]


def test_wlast_checked_on_a_burst_not_performed():
    model = bm.BridgeModel(ports=4, data_bytes=16, id_bits=4)
    model.set_window(2, 0, bm.Window())
    model.apply()
    miss = model.write(2, 1, 0x7000, 4, 4, bm.INCR, [(0, 0xFFFF)] * 4, wlast_beat=1)
    assert miss.resp == {bm.DECERR} and miss.faults == [bm.FC_WLAST, bm.FC_WIN_MISS]
    other = model.write(1, 1, 0x7000, 1, 4, bm.INCR, [(0, 0xFFFF)])
    assert other.resp == {bm.SLVERR} and other.note == "flush"


def test_shapes_not_performed_are_slverr_without_fault():
    shapes = (
        dict(addr=0x7000, length=2, size=5, burst=bm.INCR),
        dict(addr=0x7000, length=2, size=4, burst=3),
        dict(addr=0x7000, length=3, size=4, burst=bm.WRAP),
        dict(addr=0x7008, length=4, size=4, burst=bm.WRAP),
    )
    for number, shape in enumerate(shapes):
        model = bm.BridgeModel(ports=4, data_bytes=16, id_bits=4)
        assert not bm.shape_supported(data_bytes=16, **shape)
        wdata = [(0, 0xFFFF)] * shape["length"]
        write = model.write(1, number, wdata=wdata, **shape)
        assert write.resp == {bm.SLVERR} and not write.faults and not write.lines
        assert not write.performed and model.failed == {0x10 | number}
        read = model.read(1, number, **shape)
        assert read.resp == {bm.SLVERR} and not read.faults and read.zero_data
        assert read.piece_ends == [shape["length"] - 1]
        assert set(read.expected_lanes(0, None).values()) == {0}


def test_shape_checks_rank_below_parity_and_the_safe_state():
    model = bm.BridgeModel(ports=4, data_bytes=16, id_bits=4)
    wide = dict(addr=0x7000, length=2, size=5, burst=bm.INCR)
    parity = model.write(0, 1, wdata=[(0, 0xFFFF)] * 2, addr_par_bytes=(0,), **wide)
    assert parity.resp == {bm.SLVERR} and parity.faults == [bm.FC_AW_ADDR_PAR]
    fatal = model.read(0, 2, ctl_par_bytes=(bm.CTL_SHAPE,), **wide)
    assert fatal.fatal and not fatal.answered
    model.set_window(2, 0, bm.Window())
    model.state = bm.STATE_RUN
    model.apply()
    miss = model.write(2, 1, wdata=[(0, 0xFFFF)] * 2, **wide)
    assert miss.resp == {bm.SLVERR, bm.DECERR} and miss.open_faults == [bm.FC_WIN_MISS]
    assert not miss.faults


def test_write_ack_error_refuses_the_ordered_domain():
    model = bm.BridgeModel(ports=4, data_bytes=16, id_bits=4)
    full = [(0, 0xFFFF)] * 8
    first = model.write(2, 5, 0x4000, 8, 4, bm.INCR, full)
    model.write_ack_error(first, 1)
    assert first.resp == {bm.SLVERR} and len(first.lines) == 1
    assert model.refused == {0x25} and not model.failed
    later = model.write(2, 5, 0x5000, 4, 4, bm.INCR, full[:4])
    assert later.resp == {bm.SLVERR} and later.faults == [bm.FC_WACK_ERR] and not later.lines
    empty = model.write(2, 5, 0x6000, 4, 4, bm.INCR, [(0, 0)] * 4)
    assert empty.resp == {bm.OKAY}
    assert model.write(2, 6, 0x5000, 4, 4, bm.INCR, full[:4]).resp == {bm.OKAY}
    assert model.write(1, 5, 0x5000, 4, 4, bm.INCR, full[:4]).resp == {bm.OKAY}

    # The home knows the number only: per-port strict on port 2 is domain 0x20
    model.refused.add(0x20)
    model.set_dmode(2, bm.DMODE_PER_PORT)
    model.apply()
    assert model.write(2, 9, 0x5000, 4, 4, bm.INCR, full[:4]).resp == {bm.SLVERR}
    model.set_dmode(2, bm.DMODE_RELAXED)
    model.apply()
    relaxed = model.write(2, 5, 0x5000, 16, 4, bm.INCR, full * 2)
    assert relaxed.resp == {bm.OKAY} and relaxed.domain is None
    model.write_ack_error(relaxed, 0)
    assert model.refused == {0x25, 0x20} and len(relaxed.lines) == 3
    model.link_down()
    assert not model.refused


def test_address_parity_ranks_above_a_window_miss():
    model = bm.BridgeModel()
    model.set_window(0, 0, bm.Window(en=True, size_log2=32, base=0, target=0))
    model.apply()
    line = dict(addr=0x5_0000_0000, length=2, size=5, burst=bm.INCR)
    write = model.write(0, 1, wdata=[(0, 0xFFFFFFFF)] * 2, addr_par_bytes=(4,), **line)
    assert write.resp == {bm.SLVERR} and write.faults == [bm.FC_AW_ADDR_PAR] and not write.lines
    read = model.read(0, 1, addr_par_bytes=(4,), **line)
    assert read.resp == {bm.SLVERR} and read.faults == [bm.FC_AR_ADDR_PAR] and read.zero_data
    miss = model.read(0, 2, **line)
    assert miss.resp == {bm.DECERR} and miss.faults == [bm.FC_WIN_MISS]
