import random
from collections import deque

from dv.model.hn_flit import (
    AXI_BURST_INCR,
    AXI_LEN_LINE,
    AXI_SIZE_32,
    HALF_BYTES,
    LINE_BYTES,
    RESP_OKAY,
    axi_ctl_parity,
    bad_parity_bytes,
    line_from_halves,
    line_halves,
    mask_of_strobes,
    merge_bytes,
    odd_parity,
    rctl_parity,
    resp_parity,
)

NUM_READ_IDS = 32  # one per request tracker
WRITE_ID = 0


class AxiMemory:
    """AXI4 slave behind the home's memory port, cycle by cycle.

    receive() takes the handshakes of the last cycle; transmit() returns the slave's outputs for the
    next one. Writes become visible at their B handshake and a read returns memory as it stood at its
    AR handshake, so a read issued ahead of an earlier write's response misses that write. Events for
    the reference model go to the callbacks on_ar, on_r, on_aw, on_w and on_b.
    """

    def __init__(self, seed, initial, latency=40, ready_stall=0.0, valid_stall=0.0, interleave=0.0):
        self.rng = random.Random(f"mem:{seed}")
        self.initial = initial
        self.latency = latency
        self.ready_stall = ready_stall
        self.valid_stall = valid_stall
        self.interleave = interleave  # chance of taking another read's beat between two beats
        self.content = {}
        self.errors = []
        self.on_ar = self.on_r = self.on_aw = self.on_w = self.on_b = None

        self.aw_count = 0
        self.w_count = 0
        self.aws = {}  # write index -> (line, cycle)
        self.wbeats = {}  # write index -> list of (half, strobes, dpar)
        self.b_queue = deque()  # [index, due]
        self.reads = []  # open reads: dict
        self.current_read = None  # the read whose beat is on the R pins
        self.drive = self.idle_drive()
        self.inject = {"rresp": [], "bresp": [], "rdata_par": 0, "rctl_par": 0, "bctl_par": 0}
        self.counts = {"ar": 0, "aw": 0, "w": 0, "r": 0, "b": 0, "max_reads": 0}

    # CONTENT
    def line(self, line):
        return self.content.get(line, self.initial(line))

    def snapshot(self):
        copy = dict(self.content)
        initial = self.initial
        return lambda line: copy.get(line, initial(line))

    # ERROR INJECTION
    def fail_read(self, resp, line=None):
        """The next read (of line, when given) returns resp on both beats."""
        self.inject["rresp"].append((line, resp))

    def fail_write(self, resp, line=None):
        self.inject["bresp"].append((line, resp))

    def flip_rdata_parity(self, count=1):
        self.inject["rdata_par"] += count

    @staticmethod
    def idle_drive():
        return {"awready": 0, "wready": 0, "arready": 0, "bvalid": 0, "bid": 0, "bresp": 0, "bpar": 0,
                "rvalid": 0, "rid": 0, "rdata": 0, "rresp": 0, "rlast": 0, "rdata_par": 0, "rctl_par": 0}

    # HANDSHAKES OF THE LAST CYCLE
    def receive(self, now, pins):
        drive = self.drive
        if pins["arvalid"] and drive["arready"]:
            self._ar(now, pins)
        if pins["awvalid"] and drive["awready"]:
            self._aw(now, pins)
        if pins["wvalid"] and drive["wready"]:
            self._w(now, pins)
        if drive["rvalid"] and pins["rready"]:
            self._r_done(now)
        if drive["bvalid"] and pins["bready"]:
            self._b_done(now)

    def _check_ax(self, now, name, pins, axid_ok):
        prefix = name.lower()
        addr = pins[f"{prefix}addr"]
        fields = [pins[f"{prefix}{field}"] for field in ("id", "len", "size", "burst", "lock", "cache", "qos", "prot")]
        if not axid_ok(fields[0]):
            self._error(now, f"{name} ID {fields[0]} not allowed")
        if (fields[1], fields[2], fields[3]) != (AXI_LEN_LINE, AXI_SIZE_32, AXI_BURST_INCR):
            self._error(now, f"{name} LEN {fields[1]} SIZE {fields[2]} BURST {fields[3]}: every burst is one line")
        if any(fields[4:]):
            self._error(now, f"{name} LOCK, CACHE, QOS and PROT must be zero, got {fields[4:]}")
        if addr % LINE_BYTES:
            self._error(now, f"{name} address {addr:#x} is not line aligned")
        if bad_parity_bytes(addr, pins[f"{prefix}addr_par"], 5):
            self._error(now, f"{name} address parity wrong for {addr:#x}")
        if pins[f"{prefix}ctl_par"] != axi_ctl_parity(*fields):
            self._error(now, f"{name} control parity wrong")
        return addr - addr % LINE_BYTES, fields[0]

    def _ar(self, now, pins):
        line, arid = self._check_ax(now, "AR", pins, lambda axid: axid < NUM_READ_IDS)
        if any(read["id"] == arid for read in self.reads):
            self._error(now, f"AR with ARID {arid} while a read of that ID is open")
        resp = RESP_OKAY
        for item in self.inject["rresp"]:
            if item[0] in (None, line):
                resp = item[1]
                self.inject["rresp"].remove(item)
                break
        snapshot = self.line(line)
        self.reads.append({"id": arid, "line": line, "due": now + self.latency, "next": 0,
                           "halves": line_halves(snapshot), "resp": resp})
        self.counts["ar"] += 1
        self.counts["max_reads"] = max(self.counts["max_reads"], len(self.reads))
        if self.on_ar:
            self.on_ar(now, arid, line, snapshot)

    def _aw(self, now, pins):
        line, awid = self._check_ax(now, "AW", pins, lambda axid: axid == WRITE_ID)
        index = self.aw_count
        self.aw_count += 1
        self.aws[index] = (line, now)
        self.counts["aw"] += 1
        if self.on_aw:
            self.on_aw(now, index, line)
        self._write_ready(now, index)

    def _w(self, now, pins):
        index = self.w_count
        beats = self.wbeats.setdefault(index, [])
        half, strobes, last = pins["wdata"], pins["wstrb"], pins["wlast"]
        if bad_parity_bytes(half, pins["wdata_par"], HALF_BYTES):
            self._error(now, f"W data parity wrong on beat {len(beats)} of memory write {index}")
        if pins["wstrb_par"] != odd_parity(strobes, 4):
            self._error(now, f"W strobe parity wrong on memory write {index}")
        if pins["wlast_par"] != odd_parity(last, 1):
            self._error(now, f"W last parity wrong on memory write {index}")
        if last != (len(beats) == 1):
            self._error(now, f"WLAST {last} on beat {len(beats)} of memory write {index}")
        beats.append((half, strobes))
        self.counts["w"] += 1
        if len(beats) == 2:
            self.w_count += 1
            self._write_ready(now, index)

    def _write_ready(self, now, index):
        if index not in self.aws or len(self.wbeats.get(index, ())) < 2:
            return
        line, aw_cycle = self.aws[index]
        beats = self.wbeats[index]
        mask = mask_of_strobes([beats[0][1], beats[1][1]])
        data = line_from_halves([beats[0][0], beats[1][0]])
        if self.on_w:
            self.on_w(now, index, mask, data)
        self.b_queue.append([index, max(aw_cycle + self.latency, now + 1)])

    def _r_done(self, now):
        read = self.current_read
        beat = read["next"]
        drive = self.drive
        if self.on_r:
            self.on_r(now, read["id"], beat, drive["rdata"], drive["rdata_par"], drive["rresp"], drive["rlast"])
        read["next"] += 1
        self.counts["r"] += 1
        if read["next"] == 2:
            self.reads.remove(read)
        self.current_read = None

    def _b_done(self, now):
        index, _ = self.b_queue.popleft()
        line, _ = self.aws.pop(index)
        beats = self.wbeats.pop(index)
        mask = mask_of_strobes([beats[0][1], beats[1][1]])
        data = line_from_halves([beats[0][0], beats[1][0]])
        resp = self.drive["bresp"]
        if resp == RESP_OKAY:
            self.content[line] = merge_bytes(self.line(line), data, mask)
        self.counts["b"] += 1
        if self.on_b:
            self.on_b(now, index, resp)

    # OUTPUTS FOR THE NEXT CYCLE
    def transmit(self, now):
        old = self.drive
        drive = self.idle_drive()
        for name in ("awready", "wready", "arready"):
            drive[name] = int(self.rng.random() >= self.ready_stall)

        # A valid stays up with the same payload until its handshake.
        if old["bvalid"] and self.b_queue and self.b_queue[0][1] == -1:
            for name in ("bvalid", "bid", "bresp", "bpar"):
                drive[name] = old[name]
        elif self.b_queue and self.b_queue[0][1] <= now and self.rng.random() >= self.valid_stall:
            index = self.b_queue[0][0]
            line = self.aws[index][0]
            resp = RESP_OKAY
            for item in self.inject["bresp"]:
                if item[0] in (None, line):
                    resp = item[1]
                    self.inject["bresp"].remove(item)
                    break
            self.b_queue[0][1] = -1
            drive.update(bvalid=1, bid=WRITE_ID, bresp=resp, bpar=resp_parity(WRITE_ID, resp))
            if self.inject["bctl_par"]:
                self.inject["bctl_par"] -= 1
                drive["bpar"] ^= 2

        if old["rvalid"] and self.current_read is not None:
            for name in ("rvalid", "rid", "rdata", "rresp", "rlast", "rdata_par", "rctl_par"):
                drive[name] = old[name]
        else:
            self.current_read = None
            read = self._pick_read(now)
            if read is not None and self.rng.random() >= self.valid_stall:
                beat = read["next"]
                half = read["halves"][beat]
                dpar = odd_parity(half, HALF_BYTES)
                if self.inject["rdata_par"]:
                    self.inject["rdata_par"] -= 1
                    dpar ^= 1 << self.rng.randrange(HALF_BYTES)
                last = int(beat == 1)
                drive.update(rvalid=1, rid=read["id"], rdata=half, rresp=read["resp"], rlast=last, rdata_par=dpar,
                             rctl_par=rctl_parity(read["id"], read["resp"], last))
                if self.inject["rctl_par"]:
                    self.inject["rctl_par"] -= 1
                    drive["rctl_par"] ^= 1
                self.current_read = read
        self.drive = drive
        return drive

    def _pick_read(self, now):
        due = [read for read in self.reads if read["due"] <= now]
        if not due:
            return None
        started = [read for read in due if read["next"] == 1]
        if started and self.rng.random() >= self.interleave:
            return started[0]
        return self.rng.choice(due)

    # RESET OF THE HOME
    def home_reset(self):
        """The master went away: writes with address and both beats are kept, the rest dropped."""
        for index in sorted(self.aws):
            beats = self.wbeats.get(index, [])
            if len(beats) == 2:
                line = self.aws[index][0]
                mask = mask_of_strobes([beats[0][1], beats[1][1]])
                self.content[line] = merge_bytes(self.line(line), line_from_halves([beats[0][0], beats[1][0]]), mask)
        self.aws.clear()
        self.wbeats.clear()
        self.b_queue.clear()
        self.reads.clear()
        self.aw_count = self.w_count = 0
        self.current_read = None
        self.drive = self.idle_drive()

    def idle(self):
        return not (self.aws or self.wbeats or self.b_queue or self.reads)

    def _error(self, now, text):
        self.errors.append(f"cycle {now}: memory: {text}")
