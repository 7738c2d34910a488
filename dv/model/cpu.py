from collections import deque

from dv.model.flit import (
    LINE_BYTES,
    OP_GET_OWN,
    OP_GRANT,
    OP_RD_DATA,
    OP_RD_SHARED,
    OP_RELEASE,
    OP_SNP_INV,
    OP_SNP_RSP,
    OP_WR_ACK,
    OP_WR_LINE,
    Msg,
    line_of,
)


class Op:
    """One CPU operation; done turns True and result holds the bytes read, if any."""

    def __init__(self, kind, addr, data=None, predicate=None, interval=0, release=False):
        self.kind = kind
        self.addr = addr
        self.data = data
        self.predicate = predicate
        self.interval = interval
        self.release = release
        self.done = False
        self.result = None
        self.issued = None
        self.completed = None
        self.polls = 0


class CachedLine:
    def __init__(self, data, owned):
        self.data = bytearray(data)
        self.owned = owned
        self.dirty = 0


class CpuModel:
    """An in-order CPU with a write-back cache, one outstanding miss, talking to the home.

    Loads use read-shared, stores get ownership and keep dirty bytes, and dirty bytes go back
    through a write-line with their mask. Snoops are answered the way the bridge answers them, so
    a snoop that overtakes a grant gets PENDING and the line is written back once the grant lands.
    """

    def __init__(self, home, agent):
        if not 1 <= agent <= 15:
            raise ValueError("CPU agents are 1 to 15")
        self.home = home
        self.agent = agent
        self.cache = {}
        self.ops = deque()
        self.miss = None  # (line, op code, snooped)
        self.wait_until = 0
        self.txn = 0
        self.errors = []
        self.acks = 0

    # PROGRAM
    def read(self, addr, length=LINE_BYTES):
        return self._queue(Op("read", addr, data=length))

    def write(self, addr, data):
        if line_of(addr) != line_of(addr + len(data) - 1):
            raise ValueError("a CPU write stays within one line")
        return self._queue(Op("write", addr, data=bytes(data)))

    def writeback(self, addr, release=False):
        """Give up the line: write-line of its dirty bytes, or a release when clean."""
        return self._queue(Op("writeback", addr, release=release))

    def poll(self, addr, predicate, length=LINE_BYTES, interval=20):
        """Read addr until predicate(bytes) holds; result is the bytes that satisfied it."""
        return self._queue(Op("poll", addr, data=length, predicate=predicate, interval=interval))

    def idle(self):
        return not self.ops and self.miss is None

    def _queue(self, op):
        self.ops.append(op)
        return op

    # CYCLE
    def tick(self, now):
        for channel in ("snp", "rsp", "dati"):
            while True:
                msg = self.home.pop(self.agent, channel, now)
                if msg is None:
                    break
                self._receive(msg, now)
        if self.miss is None and now >= self.wait_until:
            self._execute(now)

    def _execute(self, now):
        while self.ops and self.miss is None and now >= self.wait_until:
            op = self.ops[0]
            if op.issued is None:
                op.issued = now
            line = line_of(op.addr)
            cached = self.cache.get(line)
            if op.kind in ("read", "poll"):
                if cached is None:
                    self._request(OP_RD_SHARED, line, now)
                    return
                offset = op.addr - line
                value = bytes(cached.data[offset:offset + op.data])
                if op.kind == "poll" and not op.predicate(value):
                    op.polls += 1
                    self.wait_until = now + op.interval
                    return
                self._finish(op, now, value)
            elif op.kind == "write":
                if cached is None or not cached.owned:
                    self._request(OP_GET_OWN, line, now)
                    return
                self._store(cached, op)
                self._finish(op, now)
            else:
                if cached is not None:
                    self._give_up(line, cached, now, release_clean=True)
                self._finish(op, now)

    def _finish(self, op, now, result=None):
        op.result = result
        op.done = True
        op.completed = now
        self.ops.popleft()

    def _store(self, cached, op):
        offset = op.addr - line_of(op.addr)
        cached.data[offset:offset + len(op.data)] = op.data
        cached.dirty |= ((1 << len(op.data)) - 1) << offset

    def _request(self, code, line, now):
        self.txn = (self.txn + 1) & 0xFF
        self.miss = [line, code, False]
        self.home.send(self.agent, Msg(code, txn=self.txn, addr=line), now)

    def _give_up(self, line, cached, now, release_clean):
        """Ends ownership (or sharing) of a cached line."""
        del self.cache[line]
        if not cached.owned:
            return
        if cached.dirty:
            msg = Msg(OP_WR_LINE, txn=self.txn, addr=line, mask=cached.dirty, data=bytes(cached.data))
            self.home.send(self.agent, msg, now)
        elif release_clean:
            self.home.send(self.agent, Msg(OP_RELEASE, txn=self.txn, addr=line), now)

    # MESSAGES FROM THE HOME
    def _receive(self, msg, now):
        if msg.op == OP_SNP_INV:
            self._snoop(msg, now)
        elif msg.op in (OP_RD_DATA, OP_GRANT):
            self._fill(msg, now)
        elif msg.op == OP_WR_ACK:
            self.acks += 1
            if msg.err:
                self.errors.append(f"cycle {now}: write-ack with error for {msg.addr:#x}")
        else:
            self.errors.append(f"cycle {now}: unexpected {msg}")

    def _snoop(self, msg, now):
        line = msg.line
        cached = self.cache.get(line)
        if self.miss is not None and self.miss[0] == line:
            # A grant may be in flight behind this snoop, so the home must wait for our release.
            self.miss[2] = True
            self.cache.pop(line, None)
            pending = True
        elif cached is not None and cached.owned and cached.dirty:
            # The write-line goes first, so PENDING is resolved by it at the home.
            self._give_up(line, cached, now, release_clean=False)
            pending = True
        elif cached is not None:
            del self.cache[line]
            pending = False
        else:
            pending = True
        self.home.send(self.agent, Msg(OP_SNP_RSP, txn=msg.txn, addr=line, pending=pending), now)

    def _fill(self, msg, now):
        if self.miss is None or self.miss[0] != msg.line:
            self.errors.append(f"cycle {now}: {msg} with no miss outstanding")
            return
        line, code, snooped = self.miss
        self.miss = None
        if msg.err:
            self.errors.append(f"cycle {now}: {msg} carries an error")
            return
        op = self.ops[0]
        if code == OP_RD_SHARED:
            if snooped:
                # Use the data once and keep no copy, because the line was invalidated in flight.
                offset = op.addr - line
                value = bytes(msg.data[offset:offset + op.data])
                if op.kind == "poll" and not op.predicate(value):
                    op.polls += 1
                    self.wait_until = now + op.interval
                else:
                    self._finish(op, now, value)
            else:
                self.cache[line] = CachedLine(msg.data, owned=False)
        else:
            cached = CachedLine(msg.data, owned=True)
            self.cache[line] = cached
            self._store(cached, op)
            self._finish(op, now)
            if snooped:
                self._give_up(line, cached, now, release_clean=True)
        self._execute(now)

