from dataclasses import dataclass, field

# AXI
FIXED, INCR, WRAP = 0, 1, 2
OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3
RESP_NAMES = {OKAY: "OKAY", EXOKAY: "EXOKAY", SLVERR: "SLVERR", DECERR: "DECERR"}
BURST_NAMES = {FIXED: "FIXED", INCR: "INCR", WRAP: "WRAP", 3: "reserved"}

# BRIDGE
LINE_BYTES = 64
ADDR_BITS = 40
WIN_GRAN_BITS = 12
NUM_WINDOWS = 4
MAX_READ_PIECE_BEATS = 64
DMODE_PER_ID, DMODE_PER_PORT, DMODE_RELAXED = 0, 1, 2
STATE_RUN, STATE_FLUSH, STATE_SAFE = 0, 1, 2

# Control parity bytes of AW and AR
CTL_ID, CTL_LEN, CTL_SHAPE, CTL_ATTR, CTL_PROT = range(5)
FATAL_CTL_BYTES = {CTL_ID, CTL_LEN, CTL_SHAPE}

# Fault codes
FC_AW_ADDR_PAR = 1
FC_AW_CTL_PAR = 2
FC_AR_ADDR_PAR = 3
FC_AR_CTL_PAR = 4
FC_W_PAR = 5
FC_WBUF_PAR = 6
FC_ROB_PAR = 7
FC_DATI_PAR = 8
FC_WIN_MISS = 25
FC_GRANT_ERR = 26
FC_WACK_ERR = 27
FC_WLAST = 28
FATAL_DEFAULT = {2, 4, 9, 10, 11, 12, 13, 15, 16, 17, 19, 20, 21, 22, 23, 24, 28}

# REGISTER MAP
REG_ID = 0x000
REG_STATE = 0x004
REG_CMD = 0x008
REG_RETRY_MAX = 0x00C
REG_FLUSH_LIMIT = 0x010
REG_TIMEOUT = 0x014
REG_TICK_DIV = 0x018
REG_FAULT_STATUS = 0x020
REG_FAULT_PROMOTE = 0x024
REG_FAULT_IRQ_EN = 0x028
REG_FAULT_FIRST = 0x02C
REG_INJ_CTRL = 0x030
REG_DOM_FAILED_LO = 0x040
REG_DOM_FAILED_HI = 0x044
REG_SHADOW_BASE = 0x100
REG_ACTIVE_BASE = 0x200
REG_PORT_STRIDE = 0x040
REG_PORT_DMODE = 0x000
REG_PORT_QOS = 0x004
REG_PORT_WIN_BASE = 0x010
REG_PORT_WIN_TARGET = 0x014
REG_PORT_WIN_CFG = 0x018
REG_WIN_STRIDE = 0x00C

CMD_APPLY, CMD_FLUSH, CMD_RESUME = 1, 2, 4
APPLY_IDLE, APPLY_BUSY, APPLY_DONE, APPLY_REJECTED, APPLY_ABORTED = range(5)
ID_MAGIC = 0xCB10
ID_VERSION = 0x10


def port_reg(port, offset, active=False):
    return (REG_ACTIVE_BASE if active else REG_SHADOW_BASE) + REG_PORT_STRIDE * port + offset


def window_reg(port, window, offset, active=False):
    return port_reg(port, offset + REG_WIN_STRIDE * window, active)


def odd_parity8(value):
    return 0 if bin(value & 0xFF).count("1") % 2 else 1


def line_of(addr):
    return addr - addr % LINE_BYTES


# CONFIGURATION
@dataclass
class Window:
    en: bool = False
    size_log2: int = 0
    base: int = 0  # address bits 39:12
    target: int = 0

    def hits(self, addr):
        if not self.en:
            return False
        return addr >> self.size_log2 == (self.base << WIN_GRAN_BITS) >> self.size_log2

    def translate(self, addr):
        low = addr & ((1 << self.size_log2) - 1)
        high = ((self.target << WIN_GRAN_BITS) >> self.size_log2) << self.size_log2
        return (high | low) & ((1 << ADDR_BITS) - 1)

    def registers(self):
        return self.base, self.target, int(self.en) | (self.size_log2 << 8)

    @classmethod
    def from_registers(cls, base, target, cfg):
        return cls(en=bool(cfg & 1), size_log2=(cfg >> 8) & 0x3F, base=base & 0xFFFFFFF,
                   target=target & 0xFFFFFFF)


def reset_windows():
    return [Window(en=True, size_log2=ADDR_BITS)] + [Window() for _ in range(NUM_WINDOWS - 1)]


@dataclass
class PortConfig:
    windows: list = field(default_factory=reset_windows)
    dmode: int = DMODE_PER_ID

    def copy(self):
        return PortConfig([Window(w.en, w.size_log2, w.base, w.target) for w in self.windows],
                          self.dmode)

    def translate(self, addr):
        for window in self.windows:
            if window.hits(addr):
                return window.translate(addr)
        return None


# BURST GEOMETRY
@dataclass
class Beat:
    index: int
    addr: int  # address of the beat as AXI defines it
    low: int  # lowest active byte lane
    high: int  # highest active byte lane
    bus_addr: int  # address of byte lane 0

    def lane_addr(self, lane):
        return self.bus_addr + lane

    def lanes(self):
        return range(self.low, self.high + 1)


def shape_supported(addr, length, size, burst, data_bytes):
    """False for the shapes the bridge answers SLVERR without performing them."""
    number_bytes = 1 << size
    if number_bytes > data_bytes or burst not in (FIXED, INCR, WRAP):
        return False
    if burst == WRAP:
        return length in (2, 4, 8, 16) and addr % number_bytes == 0
    return True


def burst_beats(addr, length, size, burst, data_bytes):
    """AXI beat addresses and active byte lanes; length is AxLEN + 1.

    A shape the bridge does not perform has no AXI geometry, so each of its beats is given the
    whole bus at the start address. Only the W beat count matters for such a burst.
    """
    number_bytes = 1 << size
    if not shape_supported(addr, length, size, burst, data_bytes):
        bus_addr = addr - addr % data_bytes
        return [Beat(n, addr, 0, data_bytes - 1, bus_addr) for n in range(length)]
    aligned = addr - addr % number_bytes
    total = number_bytes * length
    wrap_low = addr - addr % total
    beats = []
    for n in range(length):
        if burst == FIXED or n == 0:
            beat_addr = addr
        else:
            beat_addr = aligned + n * number_bytes
            if burst == WRAP and beat_addr >= wrap_low + total:
                beat_addr -= total
        bus_addr = beat_addr - beat_addr % data_bytes
        low = beat_addr - bus_addr
        high = (beat_addr - beat_addr % number_bytes) - bus_addr + number_bytes - 1
        beats.append(Beat(n, beat_addr, low, high, bus_addr))
    return beats


def burst_is_legal(addr, length, size, burst, data_bytes):
    number_bytes = 1 << size
    if number_bytes > data_bytes or not 1 <= length <= 256:
        return False
    if burst == WRAP:
        return length in (2, 4, 8, 16) and addr % number_bytes == 0
    if burst == FIXED:
        return length <= 16
    last = addr - addr % number_bytes + number_bytes * length - 1
    return addr >> 12 == last >> 12


@dataclass
class Piece:
    line: int  # untranslated line address
    beats: list  # beat indices, in order
    mask: int = 0
    data: bytearray = field(default_factory=lambda: bytearray(LINE_BYTES))


def split_pieces(beats, burst):
    """Line pieces of a burst: a new piece at each line change and at a WRAP wrap-around."""
    pieces = []
    for beat in beats:
        line = line_of(beat.addr)
        if burst == FIXED and pieces:
            pieces[-1].beats.append(beat.index)
            continue
        previous = beats[pieces[-1].beats[-1]] if pieces else None
        if previous is None or line != pieces[-1].line or beat.addr < previous.addr:
            pieces.append(Piece(line, [beat.index]))
        else:
            pieces[-1].beats.append(beat.index)
    return pieces


def merge_piece(piece, beats, wdata):
    """Merge the strobed lanes of the piece's beats into its line, later beats winning."""
    for index in piece.beats:
        beat = beats[index]
        data, strobe = wdata[index]
        for lane in beat.lanes():
            if (strobe >> lane) & 1:
                offset = beat.lane_addr(lane) % LINE_BYTES
                piece.mask |= 1 << offset
                piece.data[offset] = (data >> (8 * lane)) & 0xFF


# EXPECTATIONS
@dataclass
class LineWrite:
    line: int  # translated line address
    mask: int
    data: bytes
    beats: list


@dataclass
class WriteExpect:
    port: int
    awid: int
    addr: int
    length: int
    size: int
    burst: int
    wdata: list  # (data, strobe) per beat
    dmode: int
    domain: object  # None in relaxed mode
    beats: list = field(default_factory=list)
    pieces: list = field(default_factory=list)
    lines: list = field(default_factory=list)  # written at the home when the burst is OKAY
    null_pieces: int = 0
    resp: set = field(default_factory=set)  # allowed BRESP values, empty for no response
    faults: list = field(default_factory=list)  # fault codes the burst must raise
    open_faults: list = field(default_factory=list)  # fault codes the burst may raise
    fatal: bool = False
    performed: bool = True
    note: str = ""

    @property
    def answered(self):
        return bool(self.resp)

    def describe(self):
        return (f"write id={self.awid} addr={self.addr:#012x} len={self.length - 1} "
                f"size={self.size} {BURST_NAMES[self.burst]} resp="
                f"{'/'.join(RESP_NAMES[r] for r in sorted(self.resp)) or 'none'} {self.note}")


@dataclass
class ReadBeatExpect:
    beat: Beat
    lane_addrs: dict  # lane -> translated byte address, active lanes only


@dataclass
class ReadExpect:
    port: int
    arid: int
    addr: int
    length: int
    size: int
    burst: int
    beats: list = field(default_factory=list)
    piece_ends: list = field(default_factory=list)  # beat index that ends each piece
    resp: set = field(default_factory=set)
    faults: list = field(default_factory=list)
    open_faults: list = field(default_factory=list)
    fatal: bool = False
    performed: bool = True
    zero_data: bool = False
    data_bytes: int = 32
    note: str = ""

    @property
    def answered(self):
        return bool(self.resp)

    def lines(self):
        return sorted({line_of(a) for b in self.beats for a in b.lane_addrs.values()})

    def expected_lanes(self, index, memory):
        """Expected bytes of beat index by lane, from memory(line) -> 64 bytes."""
        expect = self.beats[index]
        if self.zero_data:
            return {lane: 0 for lane in range(self.data_bytes)}
        lanes = {}
        cache = {}
        for lane, addr in expect.lane_addrs.items():
            line = line_of(addr)
            if line not in cache:
                cache[line] = memory(line)
            lanes[lane] = cache[line][addr % LINE_BYTES]
        return lanes

    def describe(self):
        return (f"read id={self.arid} addr={self.addr:#012x} len={self.length - 1} "
                f"size={self.size} {BURST_NAMES[self.burst]} resp="
                f"{'/'.join(RESP_NAMES[r] for r in sorted(self.resp)) or 'none'} {self.note}")


# BRIDGE MODEL
class BridgeModel:
    def __init__(self, ports=1, data_bytes=32, id_bits=6):
        self.ports = ports
        self.data_bytes = data_bytes
        self.id_bits = id_bits
        self.reset()

    def reset(self):
        self.shadow = [PortConfig() for _ in range(self.ports)]
        self.active = [PortConfig() for _ in range(self.ports)]
        self.shadow_written = [False] * self.ports
        self.failed = set()
        self.state = STATE_RUN
        self.forced_end = False
        self.wlast_broken = set()  # ports whose WLAST disagreed with LEN since reset
        self.refused = set()  # ordered domains the home refuses under H11 until the link drops

    # Configuration
    def set_dmode(self, port, dmode):
        self.shadow[port].dmode = dmode
        self.shadow_written[port] = True

    def set_window(self, port, index, window):
        self.shadow[port].windows[index] = window
        self.shadow_written[port] = True

    def apply(self):
        if self.state != STATE_RUN:
            return APPLY_REJECTED
        for port in range(self.ports):
            if self.shadow_written[port]:
                self.active[port] = self.shadow[port].copy()
                self.shadow_written[port] = False
        return APPLY_DONE

    def translate(self, port, addr):
        return self.active[port].translate(addr)

    def domain(self, port, axi_id, dmode=None):
        dmode = self.active[port].dmode if dmode is None else dmode
        if dmode == DMODE_RELAXED:
            return None
        if dmode == DMODE_PER_PORT:
            return 0 if self.ports == 1 else port << 4
        return axi_id if self.ports == 1 else (port << 4) | (axi_id & 0xF)

    def clear_failed(self, domains):
        self.failed -= set(domains)

    def enter_flush(self):
        if self.state == STATE_RUN:
            self.state = STATE_FLUSH

    def enter_safe(self):
        self.state = STATE_SAFE

    def resume(self):
        self.state = STATE_RUN

    # Writes
    def write(self, port, awid, addr, length, size, burst, wdata, addr_par_bytes=(),
              ctl_par_bytes=(), w_par_beat=None, wlast_beat=None):
        """Expected outcome of one write burst, presented in AW order of its port.

        addr_par_bytes and ctl_par_bytes name the AW parity bytes that are wrong,
        w_par_beat the first beat whose W parity is wrong, and wlast_beat the only beat
        that carries WLAST (None for the last beat, length or more for none).
        """
        if len(wdata) != length:
            raise ValueError("one (data, strobe) pair per beat")
        config = self.active[port]
        expect = WriteExpect(port, awid, addr, length, size, burst, list(wdata), config.dmode,
                             self.domain(port, awid))
        supported = shape_supported(addr, length, size, burst, self.data_bytes)
        expect.beats = burst_beats(addr, length, size, burst, self.data_bytes)
        expect.pieces = split_pieces(expect.beats, burst if supported else FIXED)
        for piece in expect.pieces:
            merge_piece(piece, expect.beats, wdata)
        expect.null_pieces = sum(1 for piece in expect.pieces if piece.mask == 0)

        # Fatal control parity, no response at all
        if set(ctl_par_bytes) & FATAL_CTL_BYTES:
            expect.fatal = True
            expect.performed = False
            expect.faults.append(FC_AW_CTL_PAR)
            expect.note = "fatal AW control parity"
            self.enter_flush()
            return expect

        # WLAST against LEN; after the first disagreement every later line of the port is dropped
        off_beat = None
        if wlast_beat is not None and wlast_beat != length - 1:
            off_beat = min(wlast_beat, length - 1)
        broken = port in self.wlast_broken
        if off_beat is not None and not broken:
            expect.faults.append(FC_WLAST)
            self.wlast_broken.add(port)

        # Not performed
        translated = config.translate(addr)
        if self.state != STATE_RUN:
            expect.performed = False
            expect.resp = {SLVERR}
            expect.note = "safe state" if self.state == STATE_SAFE else "flush"
            self._drop(expect)
            self._wlast_flush(expect)
            return expect
        attr_error = bool(addr_par_bytes) or bool(set(ctl_par_bytes) - FATAL_CTL_BYTES)
        if translated is None or attr_error:
            # Address and attribute parity rank above a window miss, and an AW reports one fault
            expect.performed = False
            expect.resp = {SLVERR} if attr_error else {DECERR}
            expect.faults.append(FC_AW_ADDR_PAR if attr_error else FC_WIN_MISS)
            expect.note = "AW parity" if attr_error else "window miss"
            if translated is None and not attr_error and not supported:
                self._miss_with_shape(expect)
            self._drop(expect)
            self._wlast_flush(expect)
            return expect

        if broken:
            expect.performed = False
            expect.resp = {SLVERR}
            expect.note = "port dropped after a WLAST fault"
            self._drop(expect)
            return expect

        if not supported:
            self._refuse_shape(expect)
            self._wlast_flush(expect)
            return expect

        if expect.domain is not None and expect.domain in self.failed:
            expect.performed = False
            # Nothing of a burst without a strobe can become visible, so it keeps OKAY
            expect.resp = {SLVERR} if any(piece.mask for piece in expect.pieces) else {OKAY}
            expect.note = f"domain {expect.domain} failed"
            self._wlast_flush(expect)
            return expect

        # Performed, up to a W parity error or a WLAST disagreement
        bad_piece = None
        bad_beat = None
        if w_par_beat is not None:
            expect.faults.append(FC_W_PAR)
            bad_beat = w_par_beat
        if off_beat is not None and (bad_beat is None or off_beat < bad_beat):
            bad_beat = off_beat
        if bad_beat is not None:
            bad_piece = next(i for i, p in enumerate(expect.pieces) if bad_beat in p.beats)
        for number, piece in enumerate(expect.pieces):
            if bad_piece is not None and number >= bad_piece:
                break
            if piece.mask:
                line = config.translate(piece.line)
                expect.lines.append(LineWrite(line, piece.mask, bytes(piece.data), piece.beats))
        if bad_piece is not None:
            expect.resp = {SLVERR}
            if bad_beat == w_par_beat:
                expect.note = f"W parity on beat {w_par_beat}"
            else:
                expect.note = f"WLAST disagrees on beat {off_beat}"
            self._drop(expect)
        else:
            expect.resp = {OKAY}
        if expect.lines and expect.domain in self.refused:
            expect.resp = {SLVERR}
            expect.faults.append(FC_WACK_ERR)
            expect.note += f" domain {expect.domain} refused at the home"
            expect.lines = []
        self._wlast_flush(expect)
        return expect

    def _refuse_shape(self, expect):
        expect.performed = False
        expect.resp = {SLVERR}
        expect.note = "shape not performed"
        expect.lines = []
        self._drop(expect)

    @staticmethod
    def _miss_with_shape(expect):
        # Whether a window miss or the shape decides is not specified, so either answer is taken
        # and the window-miss fault is neither required nor refused.
        expect.resp = {SLVERR, DECERR}
        if FC_WIN_MISS in expect.faults:
            expect.faults.remove(FC_WIN_MISS)
        expect.open_faults.append(FC_WIN_MISS)
        expect.note = "window miss with a shape not performed"

    def _wlast_flush(self, expect):
        if FC_WLAST in expect.faults:
            self.enter_flush()

    def _drop(self, expect):
        if expect.domain is not None:
            self.failed.add(expect.domain)

    def line_failed(self, expect, written=False):
        """A grant (written=False) or write-ack (written=True) of this burst came back with err."""
        expect.resp = {SLVERR}
        expect.faults.append(FC_WACK_ERR if written else FC_GRANT_ERR)
        if not written:
            self._drop(expect)

    def write_ack_error(self, expect, line_index):
        """The home acknowledged written line line_index of this burst with error status.

        The line is not written. In an ordered domain the rest of the burst is refused, and so
        is every later line of the domain (H11). A relaxed line starts no refusal.
        """
        expect.resp = {SLVERR}
        expect.faults.append(FC_WACK_ERR)
        if expect.domain is None:
            expect.lines = expect.lines[:line_index] + expect.lines[line_index + 1:]
        else:
            expect.lines = expect.lines[:line_index]
            self.refused.add(expect.domain)

    def link_down(self):
        self.refused.clear()

    # Reads
    def read(self, port, arid, addr, length, size, burst, addr_par_bytes=(), ctl_par_bytes=()):
        config = self.active[port]
        expect = ReadExpect(port, arid, addr, length, size, burst, data_bytes=self.data_bytes)
        beats = burst_beats(addr, length, size, burst, self.data_bytes)

        if set(ctl_par_bytes) & FATAL_CTL_BYTES:
            expect.fatal = True
            expect.performed = False
            expect.faults.append(FC_AR_CTL_PAR)
            expect.note = "fatal AR control parity"
            self.enter_flush()
            return expect

        translated = config.translate(addr)
        attr_error = bool(addr_par_bytes) or bool(set(ctl_par_bytes) - FATAL_CTL_BYTES)
        supported = shape_supported(addr, length, size, burst, self.data_bytes)
        not_performed = (self.state != STATE_RUN or translated is None or attr_error
                         or not supported)
        for beat in beats:
            lanes = {}
            for lane in beat.lanes():
                byte_addr = beat.lane_addr(lane)
                lanes[lane] = byte_addr if not_performed else config.translate(byte_addr)
            expect.beats.append(ReadBeatExpect(beat, lanes))

        if not_performed:
            expect.performed = False
            expect.zero_data = True
            if self.state != STATE_RUN:
                expect.resp = {SLVERR}
                expect.note = "safe state" if self.state == STATE_SAFE else "flush"
            elif attr_error:
                expect.resp = {SLVERR}
                expect.note = "AR parity"
            elif translated is None and not supported:
                self._miss_with_shape(expect)
            elif translated is None:
                expect.resp = {DECERR}
                expect.faults.append(FC_WIN_MISS)
                expect.note = "window miss"
            else:
                expect.resp = {SLVERR}
                expect.note = "shape not performed"
            if attr_error:
                expect.faults.append(FC_AR_ADDR_PAR)
            expect.piece_ends = [min(end, length) - 1
                                 for end in range(MAX_READ_PIECE_BEATS,
                                                  length + MAX_READ_PIECE_BEATS,
                                                  MAX_READ_PIECE_BEATS)]
            return expect

        expect.resp = {OKAY}
        if burst == FIXED:
            expect.piece_ends = [min(end, length) - 1
                                 for end in range(MAX_READ_PIECE_BEATS,
                                                  length + MAX_READ_PIECE_BEATS,
                                                  MAX_READ_PIECE_BEATS)]
        else:
            expect.piece_ends = [piece.beats[-1] for piece in split_pieces(beats, burst)]
        return expect
