from collections import defaultdict, deque

from dv.model.flit import LINE_BYTES, line_of
from dv.model.home import BRIDGE

DMODE_PER_ID = 0
DMODE_PER_PORT = 1
DMODE_RELAXED = 2

BURST_FIXED = 0
BURST_INCR = 1
BURST_WRAP = 2

RESP_OKAY = 0
RESP_EXOKAY = 1
RESP_SLVERR = 2
RESP_DECERR = 3

WINDOW_GRAIN = 0xFFF


def beat_addresses(addr, awlen, awsize, awburst):
    """Start address of every beat of an AXI burst."""
    size = 1 << awsize
    count = awlen + 1
    aligned = addr - addr % size
    if awburst == BURST_FIXED:
        return [addr] * count
    if awburst == BURST_INCR:
        return [addr] + [aligned + n * size for n in range(1, count)]
    total = size * count
    boundary = addr - addr % total
    addresses = []
    current = addr
    for _ in range(count):
        addresses.append(current)
        current = current - current % size + size
        if current >= boundary + total:
            current = boundary
    return addresses


def split_burst(addr, awlen, awsize, awburst, beats, data_bytes=32):
    """Line pieces of a write burst, as (line, mask, data) in the order the bridge resolves them.

    Bytes follow the AXI byte-lane rules, so lanes outside a narrow or unaligned beat are never
    written, whatever their strobe. A new piece starts when the line changes or a WRAP burst wraps,
    later beats win inside a piece, and pieces with no byte written are left out.
    """
    if len(beats) != awlen + 1:
        raise ValueError(f"{len(beats)} beats given for awlen {awlen}")
    size = 1 << awsize
    pieces = []
    current = None
    previous = None
    for address, (wdata, wstrb) in zip(beat_addresses(addr, awlen, awsize, awburst), beats):
        line = line_of(address)
        wrapped = previous is not None and awburst == BURST_WRAP and address < previous
        if current is None or line != current[0] or wrapped:
            current = [line, 0, bytearray(LINE_BYTES)]
            pieces.append(current)
        previous = address
        block = address - address % data_bytes
        lower = address - block
        upper = address - address % size + size - 1 - block
        for lane in range(lower, min(upper, data_bytes - 1) + 1):
            if (wstrb >> lane) & 1:
                offset = block + lane - line
                current[1] |= 1 << offset
                current[2][offset] = (wdata >> (8 * lane)) & 0xFF
    return [(line, mask, bytes(data)) for line, mask, data in pieces if mask]


class Piece:
    def __init__(self, burst, index, line, mask, data):
        self.burst = burst
        self.index = index
        self.line = line
        self.mask = mask
        self.data = data
        self.domain_index = None
        self.record = None
        self.log_index = None

    @property
    def status(self):
        return None if self.record is None else self.record.status

    def __repr__(self):
        return f"line {self.line:#x} of {self.burst}"


class Burst:
    def __init__(self, order, cycle, port, awid, addr, awlen, mode, domain_key, decerr):
        self.order = order
        self.cycle = cycle
        self.port = port
        self.awid = awid
        self.addr = addr
        self.awlen = awlen
        self.mode = mode
        self.domain_key = domain_key
        self.decerr = decerr
        self.pieces = []
        self.bresp = None
        self.b_cycle = None
        self.abandoned = False
        self.refused = False

    def __repr__(self):
        return f"write #{self.order} port {self.port} ID {self.awid} addr {self.addr:#x} (AW cycle {self.cycle})"


class WriteCheckers:
    """The three write invariants, fed by the home's write-lines and by AXI write and B events.

    (a) lines of one ordering domain become visible at the home in AW order;
    (b) at a B handshake with OKAY every written line of the burst is already visible;
    (c) every written line is applied once with its AXI bytes, and the bridge holds no ownership
    when idle.
    Every violation is appended to errors as a sentence; final() raises if there is any.
    """

    def __init__(self, home, data_bytes=32, ports=1, translate=None, strict_seq=True, allow_stale=False,
                 agent=BRIDGE):
        self.home = home
        self.data_bytes = data_bytes
        self.ports = ports
        self.translate = translate
        self.strict_seq = strict_seq
        self.allow_stale = allow_stale
        self.agent = agent

        self.bursts = []
        self.open_bursts = defaultdict(deque)  # (port, ID) -> bursts without B
        self.domains = defaultdict(list)  # domain key -> pieces in AW order
        self.pending = defaultdict(list)  # line -> pieces not yet matched
        self.unmatched = []
        self.seq = {}
        self.epoch = 0  # bridge resets seen; a chain never spans one
        self.records = 0
        self.errors = []
        home.on_write.append(self._on_write)

    # AXI SIDE
    def write(self, cycle, port, awid, addr, awlen, awsize, awburst, beats, mode, addr_parity=False):
        """Registers a write burst at its AW handshake; call in AW handshake order per port.

        A burst with an address or attribute parity error is answered SLVERR, also when its
        address misses every window."""
        target = addr if self.translate is None else self.translate(port, addr)
        key = None
        if mode == DMODE_PER_ID:
            key = ("id", port, awid, self.epoch)
        elif mode == DMODE_PER_PORT:
            key = ("port", port, self.epoch)
        burst = Burst(len(self.bursts), cycle, port, awid, addr, awlen, mode, key,
                      target is None and not addr_parity)
        burst.refused = addr_parity
        self.bursts.append(burst)
        self.open_bursts[(port, awid)].append(burst)
        if target is not None:
            for index, (line, mask, data) in enumerate(
                    split_burst(addr, awlen, awsize, awburst, beats, self.data_bytes)):
                fabric_line = (target & ~WINDOW_GRAIN) | (line & WINDOW_GRAIN)
                piece = Piece(burst, index, fabric_line, mask, data)
                burst.pieces.append(piece)
                if key is not None:
                    piece.domain_index = len(self.domains[key])
                    self.domains[key].append(piece)
                self.pending[fabric_line].append(piece)
        if self.unmatched:
            waiting, self.unmatched = self.unmatched, []
            for record, log_index in waiting:
                self._match(record, log_index)
        return burst

    def b_response(self, cycle, port, bid, bresp):
        """Checks (b) at a B handshake; the burst is the oldest open one of that ID."""
        queue = self.open_bursts.get((port, bid))
        if not queue:
            self._error(cycle, f"B on port {port} ID {bid} with no open write burst")
            return None
        burst = queue.popleft()
        burst.bresp = bresp
        burst.b_cycle = cycle
        if burst.abandoned:
            return burst
        if burst.decerr and bresp != RESP_DECERR:
            self._error(cycle, f"{burst} missed every window but got BRESP {bresp}, DECERR expected")
        if burst.refused and bresp != RESP_SLVERR:
            self._error(cycle, f"{burst} had an address parity error but got BRESP {bresp}, SLVERR expected")
        if bresp not in (RESP_OKAY, RESP_EXOKAY):
            return burst
        for piece in burst.pieces:
            if piece.record is None:
                self._error(cycle, f"B OKAY for {burst} before {piece} was visible at the home")
            elif piece.status != "applied":
                self._error(cycle, f"B OKAY for {burst} but the home {piece.status} {piece}")
        return burst

    def reset(self, cycle):
        """The bridge was reset: bursts without B lose their order and visibility obligations.

        Their lines may still be applied at most once. Sequence numbers restart.
        """
        for queue in self.open_bursts.values():
            for burst in queue:
                burst.abandoned = True
        self.open_bursts.clear()
        self.seq.clear()
        self.epoch += 1

    # HOME SIDE
    def _on_write(self, record):
        if record.agent != self.agent:
            return
        log_index = self.records
        self.records += 1
        if record.status == "stale" and not self.allow_stale:
            self._error(record.cycle, f"stale write-line from the bridge, line {record.line:#x} slot {record.txn}")
        self._match(record, log_index)

    def _check_seq(self, record, mode):
        # A domain number means another chain after a mode change, so its count starts again.
        if not record.ordered:
            return
        last_mode, last = self.seq.get(record.domain, (mode, None))
        self.seq[record.domain] = (mode, record.seq)
        if last is None or last_mode != mode:
            return
        if (record.seq - last) % 256 != 1 and self.strict_seq:
            self._error(record.cycle, f"domain {record.domain} write-line seq {record.seq} follows {last}")

    def _match(self, record, log_index):
        # A line is never applied after its burst's B, so such pieces cannot be in this write-line.
        # An unwritten piece whose B is still to come can be taken into a merged group when a
        # later piece of its domain covers all of its bytes; the bytes cannot tell the two apart.
        candidates = sorted((piece for piece in self.pending.get(record.line, [])
                             if piece.burst.b_cycle is None or piece.burst.b_cycle >= record.cycle),
                            key=lambda piece: (piece.burst.order, piece.index))
        for start in candidates:
            group = []
            mask = 0
            data = bytearray(LINE_BYTES)
            piece = start
            while (piece is not None and piece.record is None and piece.line == record.line
                   and (piece.burst.b_cycle is None or piece.burst.b_cycle >= record.cycle)):
                group.append(piece)
                mask |= piece.mask
                for offset in range(LINE_BYTES):
                    if (piece.mask >> offset) & 1:
                        data[offset] = piece.data[offset]
                if mask == record.mask and self._same_bytes(data, record.data, mask):
                    self._resolve(group, record, log_index)
                    return
                piece = self._successor(piece)
        self.unmatched.append((record, log_index))

    def _successor(self, piece):
        """The next piece that could have been merged into the same write-line."""
        key = piece.burst.domain_key
        if key is not None:
            chain = self.domains[key]
            index = piece.domain_index + 1
        else:
            chain = piece.burst.pieces
            index = piece.index + 1
        return chain[index] if index < len(chain) else None

    @staticmethod
    def _same_bytes(expected, seen, mask):
        return all(expected[i] == seen[i] for i in range(LINE_BYTES) if (mask >> i) & 1)

    def _resolve(self, group, record, log_index):
        for piece in group:
            piece.record = record
            piece.log_index = log_index
            self.pending[piece.line].remove(piece)
        last = group[-1].burst
        self._check_seq(record, last.mode)
        ordered = last.mode != DMODE_RELAXED
        if record.ordered != ordered:
            self._error(record.cycle, f"write-line for {group[-1]} has ordered={int(record.ordered)}")
        domain = self._domain_number(last)
        if record.domain != domain:
            self._error(record.cycle, f"write-line for {group[-1]} carries domain {record.domain}, {domain} expected")

    def _domain_number(self, burst):
        if self.ports == 1:
            return 0 if burst.mode == DMODE_PER_PORT else burst.awid
        if burst.mode == DMODE_PER_PORT:
            return burst.port << 4
        return burst.port << 4 | (burst.awid & 0xF)

    # END CHECKS
    def check_idle(self, cycle):
        """The bridge holds no line and has nothing open at the home."""
        owned = self.home.owned_lines(self.agent)
        if owned:
            listed = ", ".join(f"{line:#x}" for line in owned[:8])
            self._error(cycle, f"bridge still owns {len(owned)} lines at idle: {listed}")
        pending = self.home.pending(self.agent)
        if pending["txns"]:
            self._error(cycle, f"bridge has {len(pending['txns'])} requests open at the home at idle")
        if pending["snoops"]:
            self._error(cycle, f"bridge has {len(pending['snoops'])} snoops unanswered at idle")
        if pending["release"]:
            self._error(cycle, f"bridge has {len(pending['release'])} release-class messages unfinished at idle")

    def check_order(self):
        """(a) for every ordered domain; final() calls it."""
        for key, chain in self.domains.items():
            latest = -1
            latest_piece = None
            missing = []
            for piece in chain:
                if piece.burst.abandoned:
                    continue
                if piece.record is None:
                    missing.append(piece)
                    continue
                if piece.log_index < latest:
                    self._error(piece.record.cycle,
                                f"{latest_piece} became visible after the later {piece} in domain {key}")
                if piece.log_index > latest:
                    latest, latest_piece = piece.log_index, piece
                if piece.status != "applied":
                    continue
                # Pieces checked once here are either excused for every later piece or reported.
                for earlier in missing:
                    excused = (earlier.burst.bresp not in (None, RESP_OKAY, RESP_EXOKAY)
                               and earlier.burst.b_cycle < piece.burst.cycle)
                    if not excused:
                        self._error(piece.record.cycle,
                                    f"{piece} became visible while the earlier {earlier} was not written "
                                    f"in domain {key}")
                missing = []

    def final(self, require_b=True):
        """Runs the end-of-test checks and raises AssertionError listing every violation."""
        self.check_order()
        for record, _ in self.unmatched:
            self._error(record.cycle, f"write-line to {record.line:#x} mask {record.mask:#x} ({record.status}) "
                                      f"matches no outstanding AXI write: duplicate or corrupted")
        self.unmatched = []
        for burst in self.bursts:
            if burst.abandoned:
                continue
            if burst.bresp is None and require_b:
                self._error(None, f"{burst} never got a B response")
        if self.errors:
            raise AssertionError(f"{len(self.errors)} write invariant violations:\n  " + "\n  ".join(self.errors[:50]))

    def summary(self):
        pieces = [piece for burst in self.bursts for piece in burst.pieces]
        return {
            "bursts": len(self.bursts),
            "lines": len(pieces),
            "applied": sum(piece.status == "applied" for piece in pieces),
            "unwritten": sum(piece.record is None for piece in pieces),
            "write_lines": self.records,
            "errors": len(self.errors),
        }

    def _error(self, cycle, text):
        self.errors.append(text if cycle is None else f"cycle {cycle}: {text}")
