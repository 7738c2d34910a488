from dv.env.fabric import FabricLink
from dv.model.cpu import CpuModel
from dv.model.flit import (
    FULL_MASK,
    OP_GET_OWN,
    OP_GRANT,
    OP_RD_DATA,
    OP_RD_ONCE,
    OP_RELEASE,
    OP_SNP_INV,
    OP_SNP_RSP,
    OP_WR_ACK,
    OP_WR_LINE,
    Msg,
    decode_flit,
    encode_flit,
    line_halves,
    odd_parity,
)
from dv.model.home import BRIDGE, HomeModel

LINE_A = 0x1000
LINE_B = 0x1040


class Bridge:
    """Stands in for the bridge at the home's own calls, without pins or credits."""

    def __init__(self, home, snoop_answer="pending"):
        self.home = home
        self.snoop_answer = snoop_answer
        self.received = []
        self.now = 0

    def get_own(self, addr, txn=1):
        self.home.send(BRIDGE, Msg(OP_GET_OWN, txn=txn, addr=addr), self.now)

    def read_once(self, addr, txn=1):
        self.home.send(BRIDGE, Msg(OP_RD_ONCE, txn=txn, addr=addr), self.now)

    def release(self, addr, txn=1):
        self.home.send(BRIDGE, Msg(OP_RELEASE, txn=txn, addr=addr), self.now)

    def write_line(self, addr, data, mask=FULL_MASK, slot=3, domain=5, seq=0, ordered=True):
        msg = Msg(OP_WR_LINE, txn=slot, addr=addr, mask=mask, domain=domain, seq=seq, ordered=ordered)
        self.home.send(BRIDGE, msg, self.now)
        for beat, half in enumerate(line_halves(data)):
            self.home.receive_beat(BRIDGE, slot, beat, False, half, self.now)

    def tick(self, now):
        self.now = now
        for channel in ("snp", "rsp", "dati"):
            while (msg := self.home.pop(BRIDGE, channel, now)) is not None:
                self.received.append((now, msg))
                if msg.op == OP_SNP_INV and self.snoop_answer:
                    pending = self.snoop_answer == "pending"
                    self.home.send(BRIDGE, Msg(OP_SNP_RSP, txn=msg.txn, addr=msg.addr, pending=pending), now)

    def got(self, op):
        return [(when, msg) for when, msg in self.received if msg.op == op]


def run(home, agents, start, cycles):
    for now in range(start, start + cycles):
        for agent in agents:
            agent.tick(now)
        home.tick(now)
    return start + cycles


def pattern(value):
    return bytes([value]) * 64


def test_read_untouched_line_returns_seeded_pattern_after_round_trip():
    home = HomeModel(seed=7)
    bridge = Bridge(home)
    bridge.read_once(LINE_A, txn=9)
    run(home, [bridge], 0, 100)
    (when, msg), = bridge.got(OP_RD_DATA)
    assert when == 60
    assert msg.txn == 9 and not msg.err
    assert msg.data == home.default_line(LINE_A) == HomeModel(seed=7).read_line(LINE_A)
    assert msg.data != HomeModel(seed=8).read_line(LINE_A)


def test_write_line_applies_masked_bytes_and_acks_in_order():
    home = HomeModel()
    bridge = Bridge(home)
    old = home.read_line(LINE_A)
    bridge.get_own(LINE_A, txn=1)
    bridge.get_own(LINE_B, txn=2)
    now = run(home, [bridge], 0, 61)
    assert len(bridge.got(OP_GRANT)) == 2
    assert home.owned_lines() == [LINE_A, LINE_B]
    bridge.now = now
    bridge.write_line(LINE_A, pattern(0xAA), mask=0xFF, slot=4, seq=1)
    bridge.write_line(LINE_B, pattern(0xBB), slot=5, seq=2)
    run(home, [bridge], now, 100)
    acks = [msg for _, msg in bridge.got(OP_WR_ACK)]
    assert [(a.txn, a.seq, a.domain, a.err) for a in acks] == [(4, 1, 5, False), (5, 2, 5, False)]
    assert home.read_line(LINE_A) == pattern(0xAA)[:8] + old[8:]
    assert home.read_line(LINE_B) == pattern(0xBB)
    assert home.owned_lines() == []
    assert [(r.line, r.status) for r in home.log] == [(LINE_A, "applied"), (LINE_B, "applied")]
    assert home.idle() and not home.errors


def test_stale_write_line_is_discarded_counted_and_acked_with_error():
    home = HomeModel()
    bridge = Bridge(home)
    old = home.read_line(LINE_A)
    bridge.write_line(LINE_A, pattern(1))
    bridge.release(LINE_B)
    run(home, [bridge], 0, 100)
    (_, ack), = bridge.got(OP_WR_ACK)
    assert ack.err
    assert home.stale == 2
    assert home.read_line(LINE_A) == old
    assert home.log[0].status == "stale"


def test_get_ownership_snoops_dirty_cpu_which_writes_back_first():
    home = HomeModel()
    bridge = Bridge(home)
    cpu = CpuModel(home, 1)
    store = cpu.write(LINE_A + 8, b"\x11\x22")
    now = run(home, [bridge, cpu], 0, 100)
    assert store.done and home.owner(LINE_A) == 1
    bridge.now = now
    bridge.get_own(LINE_A)
    now = run(home, [bridge, cpu], now, 200)
    assert home.owner(LINE_A) == BRIDGE and LINE_A not in cpu.cache
    assert home.read_line(LINE_A)[8:10] == b"\x11\x22"
    bridge.now = now
    bridge.write_line(LINE_A, pattern(0x55), mask=0x1)
    run(home, [bridge, cpu], now, 100)
    line = home.read_line(LINE_A)
    assert line[0] == 0x55 and line[8:10] == b"\x11\x22"
    assert [r.agent for r in home.log] == [1, 0]


def test_snoop_overtakes_grant_and_pending_waits_for_write_line():
    home = HomeModel(snoop_latency=4)
    bridge = Bridge(home)
    cpu = CpuModel(home, 2)
    bridge.get_own(LINE_A, txn=7)
    run(home, [bridge, cpu], 0, 1)
    # The CPU request reaches the home one cycle after the grant was sent.
    cpu.write(LINE_A, b"\x99")
    now = run(home, [bridge, cpu], 1, 70)
    snoops = bridge.got(OP_SNP_INV)
    grants = bridge.got(OP_GRANT)
    assert snoops and grants and snoops[0][0] < grants[0][0]
    # PENDING was answered; the CPU must wait for the bridge's write-line.
    assert home.owner(LINE_A) == BRIDGE
    now = run(home, [bridge, cpu], now, 100)
    assert home.owner(LINE_A) == BRIDGE and not cpu.idle()
    bridge.now = now
    bridge.write_line(LINE_A, pattern(0x42), mask=0x3)
    run(home, [bridge, cpu], now, 150)
    assert cpu.idle() and home.owner(LINE_A) == 2
    assert cpu.cache[LINE_A].data[:2] == b"\x99\x42"


def test_returned_clears_owner_at_once():
    home = HomeModel()
    bridge = Bridge(home, snoop_answer="returned")
    cpu = CpuModel(home, 3)
    bridge.get_own(LINE_A)
    now = run(home, [bridge, cpu], 0, 70)
    cpu.write(LINE_A, b"\x01")
    run(home, [bridge, cpu], now, 200)
    assert cpu.idle() and home.owner(LINE_A) == 3
    bridge.now = 300
    bridge.write_line(LINE_A, pattern(7))
    run(home, [bridge, cpu], 300, 100)
    assert home.log[-1].status == "stale" and home.stale == 1


def test_get_ownership_from_owner_waits_for_its_release():
    home = HomeModel()
    bridge = Bridge(home)
    bridge.get_own(LINE_A, txn=1)
    now = run(home, [bridge], 0, 70)
    bridge.now = now
    bridge.get_own(LINE_A, txn=2)
    now = run(home, [bridge], now, 200)
    assert len(bridge.got(OP_GRANT)) == 1
    bridge.now = now
    bridge.release(LINE_A, txn=1)
    run(home, [bridge], now, 100)
    grants = bridge.got(OP_GRANT)
    assert [g.txn for _, g in grants] == [1, 2]
    assert grants[1][0] == now + 60
    assert home.stats["releases"] == 1 and home.owner(LINE_A) == BRIDGE


def test_requesters_are_served_in_rotation():
    home = HomeModel(round_trip=10)
    cpus = [CpuModel(home, agent) for agent in (1, 2, 3)]
    for cpu in cpus:
        for value in range(2):
            cpu.write(LINE_A, bytes([cpu.agent * 16 + value]))
            cpu.writeback(LINE_A)
    order = []
    home.on_write.append(lambda record: order.append(record.data[0]))
    run(home, cpus, 0, 400)
    assert all(cpu.idle() for cpu in cpus)
    assert order == [0x10, 0x20, 0x30, 0x11, 0x21, 0x31]


def test_link_down_clears_bridge_ownership_and_outstanding_snoops():
    home = HomeModel()
    bridge = Bridge(home, snoop_answer=None)
    cpu = CpuModel(home, 4)
    bridge.get_own(LINE_A)
    bridge.get_own(LINE_B)
    now = run(home, [bridge, cpu], 0, 70)
    cpu.write(LINE_A, b"\x05")
    now = run(home, [bridge, cpu], now, 100)
    assert not cpu.idle() and home.pending()["snoops"]
    bridge.now = now
    bridge.write_line(LINE_B, pattern(3))
    home.link_down(BRIDGE)
    run(home, [bridge, cpu], now, 100)
    assert cpu.idle() and home.owner(LINE_A) == 4
    assert home.owned_lines() == [] and home.log == []
    assert home.idle()


def test_bridge_credits_come_back_after_the_credit_loop():
    home = HomeModel(credit_loop=60)
    home.send(BRIDGE, Msg(OP_GET_OWN, txn=1, addr=LINE_A), 0)
    due = []
    for now in range(100):
        home.tick(now)
        due.append(home.credits_due(BRIDGE, "acq", now))
    assert due.index(1) == 60 and sum(due) == 1


def test_cpu_sees_flag_only_after_data():
    home = HomeModel()
    bridge = Bridge(home)
    cpu = CpuModel(home, 5)
    flag = cpu.poll(LINE_B, lambda value: value[0] == 1, length=1, interval=5)
    data = cpu.read(LINE_A)
    now = run(home, [bridge, cpu], 0, 100)
    bridge.now = now
    bridge.get_own(LINE_A, txn=1)
    bridge.get_own(LINE_B, txn=2)
    now = run(home, [bridge, cpu], now, 100)
    bridge.now = now
    bridge.write_line(LINE_A, pattern(0xD0), seq=0)
    bridge.write_line(LINE_B, pattern(0x01), seq=1)
    run(home, [bridge, cpu], now, 300)
    assert flag.done and data.done
    assert flag.polls > 0
    assert data.result == pattern(0xD0)


def test_injected_grant_error_records_no_owner():
    home = HomeModel()
    bridge = Bridge(home)
    home.fail_next(OP_GRANT, LINE_A)
    bridge.get_own(LINE_A)
    run(home, [bridge], 0, 100)
    (_, grant), = bridge.got(OP_GRANT)
    assert grant.err and home.owner(LINE_A) is None


def test_fabric_link_handshake_credits_and_flits():
    home = HomeModel(srsp_credits=8)
    link = FabricLink(home)
    quiet = {"in_reset": False, "link_req": 1, "req_valid": 0, "dato_valid": 0, "srsp_valid": 0,
             "snp_crd": 0, "rsp_crd": 0, "dati_crd": 0}
    pulses = {"acq": 0, "rel": 0, "dato": 0, "srsp": 0}
    ack = 0
    for now in range(100):
        pins = dict(quiet)
        if ack and now < 20:
            pins["rsp_crd"] = 1
        link.receive(now, pins)
        home.tick(now)
        drive = link.transmit(now, False)
        ack = drive["link_ack"]
        pulses["acq"] += drive["req_crd"] & 1
        pulses["rel"] += drive["req_crd"] >> 1
        pulses["dato"] += drive["dato_crd"]
        pulses["srsp"] += drive["srsp_crd"]
    assert link.up and pulses == {"acq": 32, "rel": 32, "dato": 64, "srsp": 8}

    msg = Msg(OP_GET_OWN, txn=3, addr=LINE_A)
    flit = encode_flit(msg)
    assert decode_flit(flit)[0].txn == 3 and not decode_flit(flit)[1]
    pins = dict(quiet, req_valid=1, req_flit=flit, req_par=odd_parity(flit, 32))
    link.receive(100, pins)
    sent = []
    for now in range(101, 200):
        link.receive(now, quiet)
        home.tick(now)
        drive = link.transmit(now, False)
        if drive["rsp"] is not None:
            sent.append(decode_flit(drive["rsp"][0])[0])
    assert [m.op for m in sent] == [OP_GRANT] and not link.errors

    bad = dict(pins, req_par=pins["req_par"] ^ 4)
    link.receive(200, bad)
    assert any("bad parity" in error for error in link.errors)
    link.receive(201, dict(quiet, link_req=0))
    assert not link.up and home.owned_lines() == []


def test_delayed_grant_lets_other_grants_pass():
    home = HomeModel()
    bridge = Bridge(home)
    home.delay_next(OP_GRANT, LINE_A, 50)
    bridge.get_own(LINE_A, txn=1)
    bridge.get_own(LINE_B, txn=2)
    run(home, [bridge], 0, 200)
    assert [(when, msg.txn) for when, msg in bridge.got(OP_GRANT)] == [(60, 2), (110, 1)]


def test_jitter_reorders_grants_but_not_write_acks():
    home = HomeModel(jitter=40, seed=5)
    bridge = Bridge(home)
    lines = [0x10000 + 64 * n for n in range(12)]
    for txn, line in enumerate(lines):
        bridge.get_own(line, txn=txn)
    now = run(home, [bridge], 0, 200)
    grants = [msg.txn for _, msg in bridge.got(OP_GRANT)]
    assert sorted(grants) == list(range(12)) and grants != list(range(12))
    bridge.now = now
    for seq, line in enumerate(lines):
        bridge.write_line(line, pattern(seq), slot=seq, seq=seq)
    run(home, [bridge], now, 200)
    assert [msg.seq for _, msg in bridge.got(OP_WR_ACK)] == list(range(12))


def test_idle_waits_for_messages_in_flight():
    home = HomeModel()
    bridge = Bridge(home)
    bridge.get_own(LINE_A)
    now = run(home, [bridge], 0, 70)
    assert home.idle() and home.owned_lines() == [LINE_A]
    bridge.now = now
    bridge.write_line(LINE_A, pattern(1))
    home.tick(now)
    assert not home.idle() and home.pending()["release"]
    run(home, [bridge], now, 100)
    assert home.idle() and home.owned_lines() == []


def test_swapped_write_acks_break_h9_once():
    home = HomeModel()
    bridge = Bridge(home)
    lines = [LINE_A, LINE_B, 0x1080]
    for txn, line in enumerate(lines):
        bridge.get_own(line, txn=txn)
    now = run(home, [bridge], 0, 70)
    home.swap_next_acks()
    bridge.now = now
    for seq, line in enumerate(lines):
        bridge.write_line(line, pattern(seq), slot=seq, seq=seq)
    run(home, [bridge], now, 100)
    assert [msg.seq for _, msg in bridge.got(OP_WR_ACK)] == [1, 0, 2]


def test_returned_after_the_owner_wrote_the_line_is_an_error():
    home = HomeModel()
    bridge = Bridge(home, snoop_answer=None)
    cpu = CpuModel(home, 6)
    bridge.get_own(LINE_A)
    now = run(home, [bridge, cpu], 0, 70)
    cpu.write(LINE_A, b"\x01")
    now = run(home, [bridge, cpu], now, 40)
    (_, snoop), = bridge.got(OP_SNP_INV)
    bridge.now = now
    bridge.write_line(LINE_A, pattern(2))
    home.send(BRIDGE, Msg(OP_SNP_RSP, txn=snoop.txn, addr=LINE_A, pending=False), now + 1)
    run(home, [bridge, cpu], now, 100)
    assert any("RETURNED" in error for error in home.errors)


def test_held_write_acks_leave_in_order_when_released():
    home = HomeModel()
    bridge = Bridge(home)
    for number, line in enumerate((LINE_A, LINE_B)):
        bridge.get_own(line, txn=number + 1)
    now = run(home, [bridge], 0, 61)
    home.hold_write_acks()
    bridge.now = now
    bridge.write_line(LINE_A, pattern(0x11), slot=7, seq=1)
    bridge.write_line(LINE_B, pattern(0x22), slot=8, seq=2)
    now = run(home, [bridge], now, 200)
    assert not bridge.got(OP_WR_ACK)
    assert home.held_write_acks() == 2 and not home.idle()
    home.release_write_acks(count=1, keep_holding=True)
    now = run(home, [bridge], now, 100)
    assert [msg.txn for _, msg in bridge.got(OP_WR_ACK)] == [7]
    home.release_write_acks()
    run(home, [bridge], now, 100)
    assert [msg.txn for _, msg in bridge.got(OP_WR_ACK)] == [7, 8]
    assert home.idle() and not home.errors


def own_lines(home, bridge, lines, start=0):
    for txn, line in enumerate(lines):
        bridge.get_own(line, txn=txn)
    now = run(home, [bridge], start, 70)
    assert home.owned_lines() == sorted(lines)
    bridge.now = now
    return now


def test_refused_write_line_refuses_the_rest_of_its_domain_until_link_down():
    home = HomeModel()
    bridge = Bridge(home)
    lines = [0x2000 + 64 * number for number in range(6)]
    old = [home.read_line(line) for line in lines]
    now = own_lines(home, bridge, lines)
    home.fail_next(OP_WR_ACK, lines[1])
    bridge.write_line(lines[0], pattern(0), slot=0, domain=5, seq=0)
    bridge.write_line(lines[1], pattern(1), slot=1, domain=5, seq=1)
    bridge.write_line(lines[2], pattern(2), slot=2, domain=6, seq=0)
    bridge.write_line(lines[3], pattern(3), slot=3, domain=5, seq=2)
    bridge.write_line(lines[4], pattern(4), slot=4, domain=5, seq=3, ordered=False)
    bridge.write_line(lines[5], pattern(5), slot=5, domain=5, seq=4)
    now = run(home, [bridge], now, 100)

    # Acknowledged in order, every later line of domain 5 with error status
    acks = [(msg.txn, msg.err) for _, msg in bridge.got(OP_WR_ACK)]
    assert acks == [(0, False), (1, True), (2, False), (3, True), (4, False), (5, True)]
    assert [r.status for r in home.log] == ["applied", "failed", "applied", "refused", "applied", "refused"]
    for number in (1, 3, 5):
        assert home.read_line(lines[number]) == old[number]
    for number in (0, 2, 4):
        assert home.read_line(lines[number]) == pattern(number)
    assert home.owned_lines() == [] and home.stale == 0
    assert home.refused_domains() == [5]

    # Another agent's write-line of the same domain number is not refused
    cpu = CpuModel(home, 2)
    cpu.write(lines[3], b"\x33")
    cpu.writeback(lines[3])
    now = run(home, [bridge, cpu], now, 200)
    assert cpu.idle() and home.log[-1].agent == 2 and home.log[-1].status == "applied"

    # The link drop ends the refusal
    home.link_down(BRIDGE)
    home.link_up(BRIDGE)
    assert home.refused_domains() == []
    now = own_lines(home, bridge, [lines[5]], now)
    bridge.write_line(lines[5], pattern(0x55), slot=6, domain=5, seq=5)
    run(home, [bridge], now, 100)
    assert home.log[-1].status == "applied" and home.read_line(lines[5]) == pattern(0x55)
    assert home.idle() and not home.errors


def test_poisoned_and_stale_write_lines_start_a_refusal():
    home = HomeModel()
    bridge = Bridge(home)
    lines = [0x3000 + 64 * number for number in range(4)]
    now = own_lines(home, bridge, lines)
    msg = Msg(OP_WR_LINE, txn=1, addr=lines[0], mask=FULL_MASK, domain=8, seq=0, ordered=True)
    home.send(BRIDGE, msg, now)
    for beat, half in enumerate(line_halves(pattern(1))):
        home.receive_beat(BRIDGE, 1, beat, False, half, now, poisoned=beat == 1)
    bridge.write_line(lines[1], pattern(2), slot=2, domain=8, seq=1)
    bridge.write_line(0x3800, pattern(3), slot=3, domain=9, seq=0)
    bridge.write_line(lines[2], pattern(4), slot=4, domain=9, seq=1)
    bridge.write_line(lines[3], pattern(5), slot=5, domain=10, seq=0)
    run(home, [bridge], now, 100)
    assert [r.status for r in home.log] == ["poisoned", "refused", "stale", "refused", "applied"]
    assert [msg.err for _, msg in bridge.got(OP_WR_ACK)] == [True, True, True, True, False]
    assert home.refused_domains() == [8, 9]
    assert home.owned_lines() == [] and home.stale == 1
