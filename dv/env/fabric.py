import random
from collections import deque

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time
from cocotb_coverage.coverage import CoverPoint

from dv.model.flit import (
    ACQUIRE_OPS,
    FLIT_BITS,
    OP_GRANT,
    OP_SNP_INV,
    FLIT_BYTES,
    HALF_BYTES,
    OP_NAMES,
    OP_SNP_RSP,
    RELEASE_OPS,
    bad_parity_bytes,
    decode_dat_hdr,
    decode_flit,
    encode_dat_hdr,
    encode_flit,
    line_halves,
    odd_parity,
)
from dv.model.home import BRIDGE, POOLS

CRD_MAX = 64


# COVER POINTS
@CoverPoint("top.fabric.snoop_before_grant", xf=lambda overtakes: overtakes, bins=[True, False],
            bins_labels=["ahead of a grant", "no grant in flight"])
def _sample_snoop(overtakes):
    pass


@CoverPoint("top.fabric.credit_exhausted", xf=lambda pool: pool, bins=list(POOLS))
def _sample_exhausted(pool):
    pass


@CoverPoint("top.fabric.read_data_first_beat", xf=lambda beat: beat, bins=[0, 1])
def _sample_first_beat(beat):
    pass


@CoverPoint("top.fabric.link_down", xf=lambda reason: reason,
            bins=["bridge dropped its request", "fabric reset", "bridge in reset"])
def _sample_link_down(reason):
    pass
STALE_FLIT_GRACE = 2  # cycles after the link drops in which a flit or credit pulse is discarded
MIN_DOWN = 4  # cycles the acknowledge stays low before it may rise again


class FabricLink:
    """Fabric side of the bridge's link, cycle by cycle and free of the simulator.

    receive() takes what the bridge drove in the last cycle, transmit() returns what the fabric
    drives in the next one. Between the two the caller ticks the home and the CPU models.
    """

    def __init__(self, home, agent=BRIDGE, seed=1, dati_shuffle=False, strict_four_phase=True, ack_linger=0):
        self.home = home
        self.agent = agent
        self.rng = random.Random(seed)
        self.ack_linger = ack_linger  # cycles the acknowledge stays high after the bridge drops its request
        self.linger_until = -1
        self.hold = 0
        self.down_until = 0
        self.dati_shuffle = dati_shuffle
        self.strict_four_phase = strict_four_phase

        self.up = False
        self.down_reason = None
        self.reset_seen = False
        self.need_req_low = False
        self.down_since = 0
        self.reset_request = False
        self.held = dict.fromkeys(POOLS, 0)  # credits the bridge holds
        self.owed = dict.fromkeys(POOLS, 0)  # credits due to the bridge, not yet pulsed
        self.overflow = dict.fromkeys(POOLS, 0)  # pulses allowed past 64, for protocol fault tests
        self.withhold = set()  # pools whose credit returns are held back until removed
        self.avail = {"snp": 0, "rsp": 0, "dati": 0}  # credits the bridge granted us
        self.dati_beats = deque()

        self.flips = []
        self.bad_parity_allowed = {"req": 0, "dato": 0, "srsp": 0}
        self.errors = []
        self.counts = {name: 0 for name in ("req", "dato", "srsp", "snp", "rsp", "dati", "link_up", "link_down")}
        self.trace = []
        self.record = False
        # Callbacks (cycle, channel, message) for every flit either way, with the cycle in which
        # the flit was on the pins: a sampled flit was driven one cycle before its sampling edge.
        self.on_flit = []

    # HOOKS
    def inject_flip(self, channel, bit, match=None, beat=None):
        """Flip one bit of the next inbound flit on channel (snp, rsp or dati) that match(msg) accepts.

        Bits count over the flit and then its parity; on dati over data, data parity, header and
        header parity. beat picks the beat of a read-data message (any beat if None).
        """
        limit = 306 if channel == "dati" else 288
        if channel not in self.avail or not 0 <= bit < limit:
            raise ValueError(f"no bit {bit} on channel {channel}")
        self.flips.append({"channel": channel, "bit": bit, "match": match, "beat": beat, "done": None})
        return self.flips[-1]

    def expect_bad_parity(self, channel, count=1):
        self.bad_parity_allowed[channel] += count

    def extra_credits(self, pool, count):
        """Pulse count credits of pool beyond the home's grant, even past 64."""
        self.owed[pool] += count
        self.overflow[pool] += count

    def link_reset(self, hold=0):
        """Drop the acknowledge at the next cycle and keep it low for at least hold cycles."""
        self.reset_request = True
        self.hold = hold

    # BRIDGE TO FABRIC
    def receive(self, now, pins):
        """pins: dict of sampled values (None where X); keys as in FabricAgent._sample."""
        if pins["in_reset"] is None:
            return
        if pins["in_reset"]:
            # The first sample may still show the values from before the reset edge.
            if self.reset_seen:
                self._check_quiet(now, pins)
            self.reset_seen = True
            self.need_req_low = False
            if self.up:
                self._take_down(now, "bridge in reset")
            return
        self.reset_seen = False
        req = pins["link_req"]
        if req is None:
            self._error(now, "fab_link_req_o is X")
            req = 0
        if req == 0:
            self.need_req_low = False
        elif not self.up and now <= self.linger_until:
            self._error(now, "fab_link_req_o rose while fab_link_ack_i was still high")

        if self.up and (req == 0 or self.reset_request):
            self._take_down(now, "bridge dropped its request" if req == 0 else "fabric reset")
            if self.reset_request:
                self.need_req_low = self.strict_four_phase
                self.reset_request = False
                self.down_until = now + self.hold
            return

        for channel in ("snp", "rsp", "dati"):
            pulse = pins[f"{channel}_crd"]
            if pulse is None:
                self._error(now, f"fab_{channel}_crd_o is X")
            elif pulse:
                if self.up:
                    self.avail[channel] += 1
                elif now - self.down_since > STALE_FLIT_GRACE or self.counts["link_down"] == 0:
                    self._error(now, f"credit pulse on fab_{channel}_crd_o while the link is down")

        self._receive_req(now, pins)
        self._receive_dato(now, pins)
        self._receive_srsp(now, pins)

    def _check_quiet(self, now, pins):
        for name in ("req_valid", "dato_valid", "srsp_valid", "snp_crd", "rsp_crd", "dati_crd", "link_req"):
            if pins[name] != 0:
                self._error(now, f"{name} is {pins[name]} during reset")

    def _flit_allowed(self, now, channel):
        if self.up:
            return True
        if now - self.down_since > STALE_FLIT_GRACE:
            self._error(now, f"{channel} flit while the link is down")
        return False

    def _take_credit(self, now, pool, what):
        if self.held[pool] == 0:
            self._error(now, f"{what} sent without a {pool} credit")
        else:
            self.held[pool] -= 1
            if self.held[pool] == 0:
                _sample_exhausted(pool)

    def _parity_ok(self, now, channel, value, parity, nbytes, what):
        bad = bad_parity_bytes(value, parity, nbytes)
        if not bad:
            return True
        if self.bad_parity_allowed[channel] > 0:
            self.bad_parity_allowed[channel] -= 1
        else:
            self._error(now, f"bad parity on {what}, bytes {bad}")
        return False

    def _receive_req(self, now, pins):
        valid = pins["req_valid"]
        if valid is None:
            self._error(now, "fab_req_valid_o is X")
            return
        if not valid or not self._flit_allowed(now, "REQ"):
            return
        flit, parity = pins["req_flit"], pins["req_par"]
        if flit is None or parity is None:
            self._error(now, "REQ flit or parity has X while valid")
            return
        msg, problems = decode_flit(flit)
        self.counts["req"] += 1
        if not self._parity_ok(now, "req", flit, parity, FLIT_BYTES, f"REQ {msg}"):
            # A header with bad parity is dropped unread, so neither its class nor its credit is
            # known. The bridge ends the link after such a fault, which resets the credits.
            self._trace(now - 1, "req", msg)
            return
        if msg.op in ACQUIRE_OPS:
            self._take_credit(now, "acq", f"REQ {msg}")
        elif msg.op in RELEASE_OPS:
            self._take_credit(now, "rel", f"REQ {msg}")
        else:
            self._error(now, f"REQ opcode {msg.op} is not a request")
            return
        for problem in problems:
            self._error(now, f"REQ {msg}: {problem}")
        self._trace(now - 1, "req", msg)
        self.home.send(self.agent, msg, now)

    def _receive_dato(self, now, pins):
        valid = pins["dato_valid"]
        if valid is None:
            self._error(now, "fab_dato_valid_o is X")
            return
        if not valid or not self._flit_allowed(now, "DAT out"):
            return
        hdr, hpar, data, dpar = (pins[name] for name in ("dato_hdr", "dato_hpar", "dato_data", "dato_dpar"))
        if None in (hdr, hpar, data, dpar):
            self._error(now, "DAT out beat has X while valid")
            return
        (txn, beat, err), problems = decode_dat_hdr(hdr)
        self.counts["dato"] += 1
        self._take_credit(now, "dato", f"DAT out txn={txn} beat={beat}")
        header_ok = self._parity_ok(now, "dato", hdr, hpar, 2, f"DAT out header txn={txn} beat={beat}")
        data_ok = self._parity_ok(now, "dato", data, dpar, HALF_BYTES, f"DAT out data txn={txn} beat={beat}")
        if header_ok:
            for problem in problems:
                self._error(now, f"DAT out txn={txn}: {problem}")
        self._trace(now - 1, "dato", (txn, beat, err))

        # Beats pair with write-lines by order, so a beat with a bad header still takes its place.
        self.home.receive_beat(self.agent, txn, beat, err, data, now, poisoned=not (header_ok and data_ok))

    def _receive_srsp(self, now, pins):
        valid = pins["srsp_valid"]
        if valid is None:
            self._error(now, "fab_srsp_valid_o is X")
            return
        if not valid or not self._flit_allowed(now, "SRSP"):
            return
        flit, parity = pins["srsp_flit"], pins["srsp_par"]
        if flit is None or parity is None:
            self._error(now, "SRSP flit or parity has X while valid")
            return
        msg, problems = decode_flit(flit)
        self.counts["srsp"] += 1
        self._take_credit(now, "srsp", f"SRSP {msg}")
        if not self._parity_ok(now, "srsp", flit, parity, FLIT_BYTES, f"SRSP {msg}"):
            self._trace(now - 1, "srsp", msg)
            self.home._credit(self.agent, "srsp", now, now)
            return
        if msg.op != OP_SNP_RSP:
            self._error(now, f"SRSP carries {OP_NAMES.get(msg.op, msg.op)}")
            return
        for problem in problems:
            self._error(now, f"SRSP {msg}: {problem}")
        self._trace(now - 1, "srsp", msg)
        self.home.send(self.agent, msg, now)

    # FABRIC TO BRIDGE
    def transmit(self, now, req_low):
        """What the fabric drives for the next cycle. req_low is the request as last sampled being 0."""
        drive = {"link_ack": int(self.up or now < self.linger_until), "req_crd": 0, "dato_crd": 0,
                 "srsp_crd": 0, "snp": None, "rsp": None, "dati": None}
        if not self.up:
            ready = (not self.need_req_low and now >= self.down_until
                     and now - max(self.down_since, self.linger_until) >= MIN_DOWN)
            if ready and not req_low:
                self._bring_up(now)
                drive["link_ack"] = 1
            return drive

        # Credit returns, one pulse per pool and cycle
        for pool in POOLS:
            self.owed[pool] += self.home.credits_due(self.agent, pool, now)
            if pool in self.withhold:
                continue
            if self.owed[pool] and self.home.rng.random() >= self.home.crd_stall:
                if self.held[pool] >= CRD_MAX and not self.overflow[pool]:
                    continue
                if self.held[pool] >= CRD_MAX:
                    self.overflow[pool] -= 1
                self.owed[pool] -= 1
                self.held[pool] += 1
                if pool == "acq":
                    drive["req_crd"] |= 1
                elif pool == "rel":
                    drive["req_crd"] |= 2
                else:
                    drive[f"{pool}_crd"] = 1

        # Inbound flits
        for channel in ("snp", "rsp"):
            if self.avail[channel] and self.home.peek(self.agent, channel, now) is not None:
                msg = self.home.pop(self.agent, channel, now)
                if msg.op == OP_SNP_INV:
                    _sample_snoop(self._grant_in_flight(msg.line))
                flit = encode_flit(msg)
                vector = self._flip(now, channel, msg, None, flit | odd_parity(flit, FLIT_BYTES) << FLIT_BITS)
                drive[channel] = (vector & ((1 << FLIT_BITS) - 1), vector >> FLIT_BITS)
                self.avail[channel] -= 1
                self.counts[channel] += 1
                self._trace(now, channel, msg)

        while True:
            msg = self.home.pop(self.agent, "dati", now)
            if msg is None:
                break
            beats = [(msg, 0), (msg, 1)]
            if self.dati_shuffle and self.rng.random() < 0.5:
                beats.reverse()
            _sample_first_beat(beats[0][1])
            self.dati_beats.extend(beats)
        if self.avail["dati"] and self.dati_beats:
            index = 0
            if self.dati_shuffle and len(self.dati_beats) > 1:
                index = self.rng.randrange(min(len(self.dati_beats), 4))
            msg, beat = self.dati_beats[index]
            del self.dati_beats[index]
            data = line_halves(msg.data)[beat]
            hdr = encode_dat_hdr(msg.txn, beat, msg.err)
            vector = data | odd_parity(data, HALF_BYTES) << 256
            vector |= hdr << 288 | odd_parity(hdr, 2) << 304
            vector = self._flip(now, "dati", msg, beat, vector)
            drive["dati"] = (
                (vector >> 288) & 0xFFFF,
                (vector >> 304) & 0x3,
                vector & ((1 << 256) - 1),
                (vector >> 256) & 0xFFFFFFFF,
            )
            self.avail["dati"] -= 1
            self.counts["dati"] += 1
            self._trace(now, "dati", (msg, beat))
        return drive

    def _grant_in_flight(self, line):
        waiting = [msg for _, msg in self.home.ports[self.agent].outbox["rsp"]]
        waiting += [entry[3] for entry in self.home.deferred if entry[1] == self.agent]
        return any(msg.op == OP_GRANT and msg.line == line for msg in waiting)

    def _flip(self, now, channel, msg, beat, vector):
        for flip in self.flips:
            if flip["done"] is not None or flip["channel"] != channel:
                continue
            if flip["beat"] is not None and beat is not None and flip["beat"] != beat:
                continue
            if flip["match"] is not None and not flip["match"](msg):
                continue
            flip["done"] = now
            flip["msg"] = msg
            return vector ^ (1 << flip["bit"])
        return vector

    # LINK STATE
    def _bring_up(self, now):
        self.up = True
        self.home.link_up(self.agent)
        for pool in POOLS:
            self.held[pool] = 0
            self.owed[pool] = self.home.grants[pool]
        self.avail = dict.fromkeys(self.avail, 0)
        self.dati_beats.clear()
        self.counts["link_up"] += 1
        self._trace(now, "link", True)

    def _take_down(self, now, reason):
        self.up = False
        self.down_since = now
        if reason != "fabric reset":
            self.linger_until = now + self.ack_linger
        self.home.link_down(self.agent)
        self.held = dict.fromkeys(POOLS, 0)
        self.owed = dict.fromkeys(POOLS, 0)
        self.overflow = dict.fromkeys(POOLS, 0)
        self.avail = dict.fromkeys(self.avail, 0)
        self.dati_beats.clear()
        self.counts["link_down"] += 1
        self._trace(now, "link", False)
        self.down_reason = reason
        _sample_link_down(reason)

    def _error(self, now, text):
        self.errors.append(f"cycle {now}: {text}")

    def _trace(self, now, channel, what):
        for callback in self.on_flit:
            callback(now, channel, what)
        if self.record:
            self.trace.append((now, channel, str(what)))


class FabricAgent:
    """Binds a HomeModel to the fab_* ports of the bridge (names as on ckb_iob_x1)."""

    def __init__(self, dut, clk, rst_n, home, period_ns, agent=BRIDGE, seed=1, fail_fast=True, **link_options):
        self.dut = dut
        self.clk = clk
        self.rst_n = rst_n
        self.home = home
        self.period_ps = round(period_ns * 1000)
        self.link = FabricLink(home, agent=agent, seed=seed, **link_options)
        self.cpus = []
        self.fail_fast = fail_fast
        self.task = None
        self.cycle = 0
        self.out = {name: getattr(dut, name) for name in (
            "fab_req_valid_o", "fab_req_flit_o", "fab_req_par_o",
            "fab_dato_valid_o", "fab_dato_hdr_o", "fab_dato_hpar_o", "fab_dato_data_o", "fab_dato_dpar_o",
            "fab_srsp_valid_o", "fab_srsp_flit_o", "fab_srsp_par_o",
            "fab_snp_crd_o", "fab_rsp_crd_o", "fab_dati_crd_o", "fab_link_req_o")}
        self.inp = {name: getattr(dut, name) for name in (
            "fab_req_crd_i", "fab_dato_crd_i", "fab_srsp_crd_i",
            "fab_snp_valid_i", "fab_snp_flit_i", "fab_snp_par_i",
            "fab_rsp_valid_i", "fab_rsp_flit_i", "fab_rsp_par_i",
            "fab_dati_valid_i", "fab_dati_hdr_i", "fab_dati_hpar_i", "fab_dati_data_i", "fab_dati_dpar_i",
            "fab_link_ack_i")}

    # CONTROL
    def start(self):
        self._drive_idle()
        self.task = cocotb.start_soon(self._run())
        return self.task

    def add_cpu(self, cpu):
        self.cpus.append(cpu)

    def now(self):
        return int(get_sim_time(unit="ps")) // self.period_ps

    async def link_up(self, timeout_cycles=500):
        for _ in range(timeout_cycles):
            if self.link.up:
                return
            await RisingEdge(self.clk)
        raise AssertionError(f"fabric link not up after {timeout_cycles} cycles")

    async def wait_for(self, condition, timeout_cycles=100000, what="condition"):
        for _ in range(timeout_cycles):
            if condition():
                return
            await RisingEdge(self.clk)
        raise AssertionError(f"{what} not reached after {timeout_cycles} cycles")

    async def wait_idle(self, timeout_cycles=20000):
        """Waits until the home has nothing open with the bridge or a CPU and every CPU is idle."""
        await self.wait_for(
            lambda: self.home.idle(self.link.agent)
            and all(cpu.idle() and self.home.idle(cpu.agent) for cpu in self.cpus),
            timeout_cycles, "fabric idle")

    def link_reset(self, hold=0):
        self.link.link_reset(hold)

    def inject_flip(self, channel, bit, match=None, beat=None):
        return self.link.inject_flip(channel, bit, match, beat)

    def expect_bad_parity(self, channel, count=1):
        self.link.expect_bad_parity(channel, count)

    def errors(self):
        return self.link.errors + self.home.errors + [e for cpu in self.cpus for e in cpu.errors]

    def check(self):
        errors = self.errors()
        if errors:
            raise AssertionError("fabric errors:\n  " + "\n  ".join(errors[:40]))

    # CYCLE LOOP
    async def _run(self):
        while True:
            await RisingEdge(self.clk)
            now = self.now()
            self.cycle = now
            pins = self._sample()
            seen = len(self.errors())
            self.link.receive(now, pins)
            for cpu in self.cpus:
                cpu.tick(now)
            self.home.tick(now)
            self._drive(self.link.transmit(now, pins["link_req"] == 0))
            if self.fail_fast and len(self.errors()) > seen:
                self.check()

    def _sample(self):
        def read(handle):
            try:
                return int(handle.value)
            except ValueError:
                return None

        reset = read(self.rst_n)
        pins = {
            "in_reset": None if reset is None else reset == 0,
            "link_req": read(self.out["fab_link_req_o"]),
            "req_valid": read(self.out["fab_req_valid_o"]),
            "dato_valid": read(self.out["fab_dato_valid_o"]),
            "srsp_valid": read(self.out["fab_srsp_valid_o"]),
            "snp_crd": read(self.out["fab_snp_crd_o"]),
            "rsp_crd": read(self.out["fab_rsp_crd_o"]),
            "dati_crd": read(self.out["fab_dati_crd_o"]),
        }
        for key, name in (("req_flit", "fab_req_flit_o"), ("req_par", "fab_req_par_o"),
                          ("dato_hdr", "fab_dato_hdr_o"), ("dato_hpar", "fab_dato_hpar_o"),
                          ("dato_data", "fab_dato_data_o"), ("dato_dpar", "fab_dato_dpar_o"),
                          ("srsp_flit", "fab_srsp_flit_o"), ("srsp_par", "fab_srsp_par_o")):
            pins[key] = read(self.out[name]) if pins[key.split("_")[0] + "_valid"] else 0
        return pins

    def _drive_idle(self):
        for handle in self.inp.values():
            handle.value = 0

    def _drive(self, drive):
        self.inp["fab_link_ack_i"].value = drive["link_ack"]
        self.inp["fab_req_crd_i"].value = drive["req_crd"]
        self.inp["fab_dato_crd_i"].value = drive["dato_crd"]
        self.inp["fab_srsp_crd_i"].value = drive["srsp_crd"]
        for channel in ("snp", "rsp"):
            flit = drive[channel]
            self.inp[f"fab_{channel}_valid_i"].value = int(flit is not None)
            self.inp[f"fab_{channel}_flit_i"].value = 0 if flit is None else flit[0]
            self.inp[f"fab_{channel}_par_i"].value = 0 if flit is None else flit[1]
        beat = drive["dati"]
        self.inp["fab_dati_valid_i"].value = int(beat is not None)
        for index, name in enumerate(("fab_dati_hdr_i", "fab_dati_hpar_i", "fab_dati_data_i", "fab_dati_dpar_i")):
            self.inp[name].value = 0 if beat is None else beat[index]


class FlitLog:
    """Keeps every fabric message with its cycle on the pins, for checks on the order of events."""

    def __init__(self, agent):
        self.agent = agent
        self.flits = []
        self.srsp_credit = {}  # (snoop tag, cycle) -> an SRSP credit was held when the snoop left
        agent.link.on_flit.append(self._seen)

    def _seen(self, cycle, channel, what):
        self.flits.append((cycle, channel, what))
        if channel == "snp":
            self.srsp_credit[(what.txn, cycle)] = self.agent.link.held["srsp"] > 0

    def messages(self, channel, op=None, line=None):
        found = []
        for cycle, seen, what in self.flits:
            if seen != channel or not hasattr(what, "op"):
                continue
            if (op is None or what.op == op) and (line is None or what.line == line):
                found.append((cycle, what))
        return found
