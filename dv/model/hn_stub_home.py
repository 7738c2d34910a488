from collections import deque

from dv.model.hn_flit import (
    FLIT_BYTES,
    HALF_BYTES,
    OP_GET_OWN,
    OP_GRANT,
    OP_RD_ONCE,
    OP_RD_SHARED,
    OP_RD_UNIQUE,
    OP_RELEASE,
    OP_SNP_INV,
    OP_WR_ACK,
    OP_WR_LINE,
    NUM_WAYS,
    OWNING_OPS,
    RESP_OKAY,
    Msg,
    axi_ctl_parity,
    bad_parity_bytes,
    set_of,
    beat_vector,
    decode,
    decode_dat_hdr,
    flit_with_parity,
    odd_parity,
)

POOLS = {"acq": 16, "rel": 16, "dati": 32, "srsp": 16}
TRACKERS = 32
EVICTORS = 4
OP_EVICT = 0
FLIT_BITS = 256

# Deliberate test bugs, for the tests that show the checkers catch them
MUTANTS = ("read_before_b", "skip_sharer", "ack_before_b", "no_owner_wait", "stale_written", "acks_swapped")


def _slice(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class Txn:
    def __init__(self, slot, agent, msg):
        self.slot = slot
        self.agent = agent
        self.msg = msg
        self.line = msg.line
        self.state = "new"
        self.waiting = set()
        self.returned = set()
        self.owner_wait = None
        self.halves = {}
        self.dead = False
        self.way_wait = False
        self.requester = None


class StubHome:
    """A plain behavioural home node with the pins of ckb_hn, for tests of the testbench itself.

    It keeps the rules of the interface specification in the simplest way: one transaction per line
    at a time, sets of eight ways with the lowest idle line as victim, one memory read per cycle and
    writes in application order. edge() takes the inputs of one cycle and returns the outputs of the
    next.
    """

    def __init__(self, agents=4, walk=30, mutant=None):
        if mutant not in (None,) + MUTANTS:
            raise ValueError(f"no mutant {mutant}")
        self.n = agents
        self.walk = walk
        self.mutant = mutant
        self.reset()

    def reset(self):
        n = self.n
        self.countdown = self.walk
        self.up = [False] * n
        self.ack = [0] * n
        self.seen_low = [True] * n
        self.grant = [dict.fromkeys(POOLS, 0) for _ in range(n)]
        self.held = [{"snp": 0, "rsp": 0, "dato": 0} for _ in range(n)]
        self.acq = [deque() for _ in range(n)]
        self.rel = [deque() for _ in range(n)]
        self.beats = [deque() for _ in range(n)]
        self.snp_q = [deque() for _ in range(n)]
        self.rsp_q = [deque() for _ in range(n)]
        self.dato_q = [deque() for _ in range(n)]
        self.acks = [deque() for _ in range(n)]  # [msg, ready]
        self.refused = [set() for _ in range(n)]
        self.trk = [None] * TRACKERS
        self.ev = [None] * EVICTORS
        self.ways = {}  # set -> lines holding a way
        self.lines = {}  # line -> deque of Txn
        self.owner = {}
        self.sharers = {}
        self.aw_q = deque()
        self.w_q = deque()
        self.writes = deque()  # (line, ack entry or None) awaiting B, issue order
        self.ar_q = deque()
        self.offline = 0
        self.prdata = 0
        self.out = self.idle_outputs()

    def idle_outputs(self):
        names = ("agent_req_crd_o", "agent_dati_crd_o", "agent_srsp_crd_o", "agent_snp_valid_o", "agent_snp_flit_o",
                 "agent_snp_par_o", "agent_rsp_valid_o", "agent_rsp_flit_o", "agent_rsp_par_o", "agent_dato_valid_o",
                 "agent_dato_hdr_o", "agent_dato_hpar_o", "agent_dato_data_o", "agent_dato_dpar_o", "agent_link_ack_o",
                 "m_awvalid_o", "m_wvalid_o", "m_arvalid_o", "m_bready_o", "m_rready_o", "pready_o")
        return dict.fromkeys(names, 0)

    # ONE CLOCK EDGE
    def edge(self, inp, rst_n=1):
        if not rst_n:
            self.reset()
            return self.out
        if self.countdown:
            self.countdown -= 1
        out = self.out
        self._registers(inp)
        self._memory(inp, out)
        for a in range(self.n):
            self._link(a, inp)
            if self.up[a]:
                self._inbound(a, inp, out)
        for a in range(self.n):
            if self.up[a]:
                self._apply_release(a)
                self._admit(a)
        for line in list(self.lines):
            self._progress(line)
        self.out = self._outputs()
        return self.out

    # REGISTERS
    def _registers(self, inp):
        """ID, STATUS, LINK_STATUS and AGENT_OFFLINE; every other offset reads as zero.

        A read is decoded in its setup phase, so its data is on the pins in the access phase."""
        self.prdata = 0
        if not inp["psel_i"]:
            return
        addr = inp["paddr_i"]
        if inp["penable_i"] and inp["pwrite_i"] and addr == 0x00C:
            self.offline = inp["pwdata_i"] & ((1 << self.n) - 1)
        elif not inp["penable_i"] and not inp["pwrite_i"]:
            up = sum(bit << a for a, bit in enumerate(self.up))
            self.prdata = {0x000: 0xCB20_0001 | self.n << 8, 0x004: int(not self.countdown), 0x008: up,
                           0x00C: self.offline}.get(addr, 0)

    # LINKS
    def _link(self, a, inp):
        req = (inp["agent_link_req_i"] >> a) & 1
        offline = (self.offline >> a) & 1
        if not req:
            self.seen_low[a] = True
        if self.up[a] and (not req or offline):
            self._down(a)
            self.seen_low[a] = not req
        elif not self.up[a] and req and not offline and self.seen_low[a] and not self.countdown:
            self.up[a] = True
            self.ack[a] = 1
            self.seen_low[a] = False
            self.grant[a] = dict(POOLS)
            self.held[a] = {"snp": 0, "rsp": 0, "dato": 0}

    def _down(self, a):
        self.up[a] = False
        self.ack[a] = 0
        for queue in (self.acq[a], self.rel[a], self.beats[a], self.snp_q[a], self.rsp_q[a], self.dato_q[a],
                      self.acks[a]):
            queue.clear()
        self.refused[a].clear()
        for line in list(self.owner):
            if self.owner[line] == a:
                del self.owner[line]
        for holders in self.sharers.values():
            holders.discard(a)
        for line in [line for ways in self.ways.values() for line in ways]:
            self._free(line)
        for txn in self.trk + self.ev:
            if txn is None:
                continue
            if txn.agent == a:
                txn.dead = True
            if a in txn.waiting:
                txn.waiting.discard(a)
                txn.returned.add(a)
            if txn.owner_wait == a:
                txn.owner_wait = None
        for _, entry in self.writes:
            if entry is not None and entry[2] == a:
                entry[3] = True

    # INBOUND
    def _inbound(self, a, inp, out):
        for pool in ("snp", "rsp", "dato"):
            self.held[a][pool] += (inp[f"agent_{pool}_crd_i"] >> a) & 1
        if (inp["agent_req_valid_i"] >> a) & 1:
            msg, _ = decode(_slice(inp["agent_req_flit_i"], a, FLIT_BITS))
            (self.rel[a] if msg.op in (OP_WR_LINE, OP_RELEASE) else self.acq[a]).append(msg)
        if (inp["agent_dati_valid_i"] >> a) & 1:
            hdr = _slice(inp["agent_dati_hdr_i"], a, 16)
            data = _slice(inp["agent_dati_data_i"], a, 256)
            dpar = _slice(inp["agent_dati_dpar_i"], a, HALF_BYTES)
            (txn, beat, err), _ = decode_dat_hdr(hdr)
            self.beats[a].append((beat, data, dpar, bool(bad_parity_bytes(data, dpar, HALF_BYTES))))
        if (inp["agent_srsp_valid_i"] >> a) & 1:
            msg, _ = decode(_slice(inp["agent_srsp_flit_i"], a, FLIT_BITS))
            self.grant[a]["srsp"] += 1
            txn = self.trk[msg.txn] if msg.txn < TRACKERS else self.ev[msg.txn - TRACKERS]
            if txn is not None and a in txn.waiting:
                txn.waiting.discard(a)
                if msg.pending and self.owner.get(txn.line) == a:
                    txn.owner_wait = a
                else:
                    txn.returned.add(a)

    # RELEASE CLASS
    def _apply_release(self, a):
        if not self.rel[a]:
            return
        msg = self.rel[a][0]
        if msg.op == OP_WR_LINE and len(self.beats[a]) < 2:
            return
        self.rel[a].popleft()
        self.grant[a]["rel"] += 1
        stale = self.owner.get(msg.line) != a
        if not stale:
            del self.owner[msg.line]
            self._free(msg.line)
        if msg.op == OP_RELEASE:
            return
        beats = [self.beats[a].popleft() for _ in range(2)]
        self.grant[a]["dati"] += 2
        halves = {beat: (data, dpar) for beat, data, dpar, _ in beats}
        bad = any(item[3] for item in beats)
        refused = msg.ordered and msg.domain in self.refused[a]
        err = (stale and self.mutant != "stale_written") or bad or refused
        if err and msg.ordered:
            self.refused[a].add(msg.domain)
        ack = Msg(OP_WR_ACK, txn=msg.txn, addr=msg.line, domain=msg.domain, seq=msg.seq, err=err)
        entry = [ack, err or not msg.mask or self.mutant == "ack_before_b", a, False]
        self.acks[a].append(entry)
        if not err and msg.mask:
            self.aw_q.append(msg.line)
            for beat in (0, 1):
                data, dpar = halves[beat]
                strobes = (msg.mask >> (32 * beat)) & 0xFFFFFFFF
                self.w_q.append((data, dpar, strobes, beat == 1))
            self.writes.append((msg.line, entry))

    # ACQUIRE CLASS
    def _admit(self, a):
        if not self.acq[a] or None not in self.trk:
            return
        msg = self.acq[a].popleft()
        slot = self.trk.index(None)
        txn = Txn(slot, a, msg)
        self.trk[slot] = txn
        self.lines.setdefault(msg.line, deque()).append(txn)
        self.grant[a]["acq"] += 1

    def _progress(self, line):
        txn = self.lines[line][0]
        owner = self.owner.get(line)
        sharers = self.sharers.setdefault(line, set())
        op = txn.msg.op
        if txn.state == "new":
            if txn.dead:
                self._end(txn)
                return
            if op not in (OP_RD_ONCE, OP_EVICT) and owner == txn.agent and self.mutant != "no_owner_wait":
                return
            if op not in (OP_RD_ONCE, OP_EVICT) and not self._way(txn):
                return
            if op == OP_EVICT:
                targets = (sharers | {owner}) - {None}
            elif op in (OP_RD_ONCE, OP_RD_SHARED):
                targets = {owner} - {None, txn.agent}
            else:
                targets = (sharers | {owner}) - {None, txn.agent}
                if self.mutant == "skip_sharer" and len(targets) > 1:
                    targets.discard(max(targets))
            for agent in sorted(targets):
                self.snp_q[agent].append(Msg(OP_SNP_INV, txn=txn.slot, addr=line))
            txn.waiting = set(targets)
            txn.state = "snoop"
        if txn.state == "snoop":
            if txn.waiting or (txn.owner_wait is not None and self.owner.get(line) == txn.owner_wait):
                return
            if txn.dead or op == OP_EVICT:
                txn.state = "done"
            else:
                txn.state = "read" if op in (OP_RD_ONCE, OP_RD_SHARED, OP_RD_UNIQUE) else "done"
        if txn.state == "read":
            if self.mutant != "read_before_b" and any(pending == line for pending, _ in self.writes):
                return
            if any(pending == line for pending in self.aw_q):
                return
            self.ar_q.append((txn.slot, line))
            txn.state = "data"
        if txn.state == "data":
            if len(txn.halves) < 2:
                return
            txn.state = "done"
        if txn.state == "done":
            for agent in txn.returned:
                sharers.discard(agent)
                if self.owner.get(line) == agent:
                    del self.owner[line]
            if op == OP_EVICT:
                self.owner.pop(line, None)
                sharers.clear()
                ways = self.ways[set_of(line)]
                ways.discard(line)
                ways.add(txn.requester.line)
                txn.requester.way_wait = False
                self._free(txn.requester.line)
            elif txn.dead:
                if op in OWNING_OPS:
                    sharers.clear()
            else:
                if op == OP_RD_SHARED:
                    sharers.add(txn.agent)
                elif op in OWNING_OPS:
                    self.owner[line] = txn.agent
                    sharers.clear()
                if op == OP_GET_OWN:
                    self.rsp_q[txn.agent].append(Msg(OP_GRANT, txn=txn.msg.txn, addr=line))
                else:
                    for beat in (0, 1):
                        data, dpar, resp = txn.halves[beat]
                        self.dato_q[txn.agent].append((txn.msg.txn, beat, resp != RESP_OKAY, data, dpar))
            self._end(txn)

    def _end(self, txn):
        queue = self.lines[txn.line]
        queue.popleft()
        if not queue:
            del self.lines[txn.line]
        if txn.slot < TRACKERS:
            self.trk[txn.slot] = None
        else:
            self.ev[txn.slot - TRACKERS] = None
        self._free(txn.line)

    # SNOOP FILTER WAYS
    def _way(self, txn):
        """True once txn's line holds a way, starting an eviction when its set is full."""
        ways = self.ways.setdefault(set_of(txn.line), set())
        if txn.line in ways:
            return True
        if txn.way_wait:
            return False
        if len(ways) < NUM_WAYS:
            ways.add(txn.line)
            return True
        idle = sorted(line for line in ways if line not in self.lines)
        if not idle or None not in self.ev:
            return False
        slot = self.ev.index(None)
        victim = Txn(TRACKERS + slot, None, Msg(OP_EVICT, addr=idle[0]))
        victim.requester = txn
        self.ev[slot] = victim
        self.lines[idle[0]] = deque([victim])
        txn.way_wait = True
        return False

    def _free(self, line):
        if line in self.lines or self.owner.get(line) is not None or self.sharers.get(line):
            return
        self.ways.get(set_of(line), set()).discard(line)

    # MEMORY
    def _memory(self, inp, out):
        if out["m_awvalid_o"] and inp["m_awready_i"]:
            self.aw_q.popleft()
        if out["m_wvalid_o"] and inp["m_wready_i"]:
            self.w_q.popleft()
        if out["m_arvalid_o"] and inp["m_arready_i"]:
            self.ar_q.popleft()
        if inp["m_bvalid_i"]:
            line, entry = self.writes.popleft()
            entry[1] = True
        if inp["m_rvalid_i"]:
            txn = self.trk[inp["m_rid_i"]]
            beat = len(txn.halves)
            txn.halves[beat] = (inp["m_rdata_i"], inp["m_rdata_par_i"], inp["m_rresp_i"])

    # OUTPUTS
    def _outputs(self):
        out = self.idle_outputs()
        out["m_bready_o"] = out["m_rready_o"] = out["pready_o"] = 1
        out["prdata_o"] = self.prdata
        for a in range(self.n):
            out["agent_link_ack_o"] |= self.ack[a] << a
            if not self.up[a]:
                continue
            pulses = 0
            for bit, pool in enumerate(("acq", "rel")):
                if self.grant[a][pool]:
                    self.grant[a][pool] -= 1
                    pulses |= 1 << bit
            out["agent_req_crd_o"] |= pulses << (2 * a)
            for pool in ("dati", "srsp"):
                if self.grant[a][pool]:
                    self.grant[a][pool] -= 1
                    out[f"agent_{pool}_crd_o"] |= 1 << a
            self._send_flit(a, out, "snp", self.snp_q[a])
            acks = self.acks[a]
            if self.mutant == "acks_swapped" and len(acks) > 1 and acks[1][1]:
                acks[0], acks[1] = acks[1], acks[0]
            while acks and acks[0][3]:
                acks.popleft()
            if acks and acks[0][1] and not self.rsp_q[a]:
                self.rsp_q[a].append(acks.popleft()[0])
            self._send_flit(a, out, "rsp", self.rsp_q[a])
            if self.dato_q[a] and self.held[a]["dato"]:
                self.held[a]["dato"] -= 1
                txn, beat, err, data, dpar = self.dato_q[a].popleft()
                hdr, hpar, _, _ = beat_vector(txn, beat, err, data)
                out["agent_dato_valid_o"] |= 1 << a
                out["agent_dato_hdr_o"] |= hdr << (16 * a)
                out["agent_dato_hpar_o"] |= hpar << (2 * a)
                out["agent_dato_data_o"] |= data << (256 * a)
                out["agent_dato_dpar_o"] |= dpar << (HALF_BYTES * a)
        if self.aw_q:
            line = self.aw_q[0]
            out.update(m_awvalid_o=1, m_awid_o=0, m_awaddr_o=line, m_awlen_o=1, m_awsize_o=5, m_awburst_o=1,
                       m_awlock_o=0, m_awcache_o=0, m_awprot_o=0, m_awqos_o=0, m_awaddr_par_o=odd_parity(line, 5),
                       m_awctl_par_o=axi_ctl_parity(0, 1, 5, 1, 0, 0, 0, 0))
        if self.w_q:
            data, dpar, strobes, last = self.w_q[0]
            out.update(m_wvalid_o=1, m_wdata_o=data, m_wstrb_o=strobes, m_wlast_o=int(last), m_wdata_par_o=dpar,
                       m_wstrb_par_o=odd_parity(strobes, 4), m_wlast_par_o=odd_parity(int(last), 1))
        if self.ar_q:
            slot, line = self.ar_q[0]
            out.update(m_arvalid_o=1, m_arid_o=slot, m_araddr_o=line, m_arlen_o=1, m_arsize_o=5, m_arburst_o=1,
                       m_arlock_o=0, m_arcache_o=0, m_arprot_o=0, m_arqos_o=0, m_araddr_par_o=odd_parity(line, 5),
                       m_arctl_par_o=axi_ctl_parity(slot, 1, 5, 1, 0, 0, 0, 0))
        return out

    def _send_flit(self, a, out, channel, queue):
        if queue and self.held[a][channel]:
            self.held[a][channel] -= 1
            flit, parity = flit_with_parity(queue.popleft())
            out[f"agent_{channel}_valid_o"] |= 1 << a
            out[f"agent_{channel}_flit_o"] |= flit << (FLIT_BITS * a)
            out[f"agent_{channel}_par_o"] |= parity << (FLIT_BYTES * a)

