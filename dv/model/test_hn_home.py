from dv.model.hn_flit import (
    FULL_MASK,
    HALF_BYTES,
    OP_GET_OWN,
    OP_GRANT,
    OP_RD_ONCE,
    OP_RD_SHARED,
    OP_RD_UNIQUE,
    OP_RELEASE,
    OP_SNP_INV,
    OP_SNP_RSP,
    OP_WR_ACK,
    OP_WR_LINE,
    RESP_OKAY,
    Msg,
    initial_line,
    line_halves,
    merge_bytes,
    odd_parity,
)
from dv.model.hn_home import HnModel, check_single_writer

LINE_A = 0x4000
LINE_B = 0x8040
SEED = 5


class Bench:
    """Feeds the model by hand, with a memory that applies writes at their B response."""

    def __init__(self, agents=4):
        self.memory = {}
        self.model = HnModel(agents, self.content)
        self.cycle = 0
        self.tags = 0
        self.arids = 0
        self.pending_writes = []
        self.writes = 0

    def content(self, line):
        return self.memory.get(line, initial_line(SEED, line))

    def step(self, cycles=1):
        self.cycle += cycles

    # AGENT TO HOME
    def req(self, agent, op, line, txn, **fields):
        self.step()
        self.model.req(self.cycle, agent, Msg(op, txn=txn, addr=line, **fields))

    def write_line(self, agent, line, data, txn, mask=FULL_MASK, bad_beat=None, **fields):
        self.req(agent, OP_WR_LINE, line, txn, mask=mask, **fields)
        for beat, half in enumerate(line_halves(data)):
            self.step()
            self.model.dati(self.cycle, agent, txn, beat, False, half, dpar_ok=bad_beat != beat)

    def srsp(self, agent, tag, line, pending):
        self.step()
        self.model.srsp(self.cycle, agent, Msg(OP_SNP_RSP, txn=tag, addr=line, pending=pending))

    # HOME TO AGENT
    def snp(self, agent, line):
        self.step()
        self.tags += 1
        self.model.snp(self.cycle, agent, Msg(OP_SNP_INV, txn=self.tags, addr=line))
        return self.tags

    def grant(self, agent, line, txn):
        self.step()
        self.model.rsp(self.cycle, agent, Msg(OP_GRANT, txn=txn, addr=line))

    def ack(self, agent, line, txn, err=False, **fields):
        self.step()
        self.model.rsp(self.cycle, agent, Msg(OP_WR_ACK, txn=txn, addr=line, err=err, **fields))

    def read(self, agent, line, txn, corrupt=False):
        """AR, both R beats and both DAT out beats of one read."""
        self.step()
        self.arids += 1
        data = self.content(line)
        self.model.mem_ar(self.cycle, self.arids, line, data)
        halves = line_halves(data)
        for beat in range(2):
            self.step()
            self.model.mem_r(self.cycle, self.arids, beat, halves[beat], odd_parity(halves[beat], HALF_BYTES),
                             RESP_OKAY, beat == 1)
        for beat in range(2):
            self.step()
            half = halves[beat] ^ (1 if corrupt else 0)
            self.model.dato(self.cycle, agent, txn, beat, False, half, odd_parity(halves[beat], HALF_BYTES))
        return data

    def memory_write(self, line, data, mask=FULL_MASK):
        """AW and W of one write, then B, which makes it visible."""
        self.step()
        index = self.writes
        self.writes += 1
        self.model.mem_aw(self.cycle, index, line)
        self.step()
        self.model.mem_w(self.cycle, index, mask, data)
        self.step()
        self.memory[line] = merge_bytes(self.content(line), data, mask)
        self.model.mem_b(self.cycle, index, RESP_OKAY)

    def final(self):
        self.step()
        self.model.final(self.cycle, self.content)
        return self.model.errors


def data_of(value):
    return bytes([value & 0xFF]) * 64


def own(bench, agent, line, txn):
    bench.req(agent, OP_GET_OWN, line, txn)
    bench.grant(agent, line, txn)


# BASIC TRANSACTIONS
def test_get_ownership_of_uncached_line():
    bench = Bench()
    own(bench, 1, LINE_A, 3)
    assert bench.final() == []
    assert bench.model.lines[LINE_A].owners() == {1}


def test_owner_writes_back_and_another_reads():
    bench = Bench()
    own(bench, 1, LINE_A, 3)
    bench.write_line(1, LINE_A, data_of(7), txn=4)
    bench.memory_write(LINE_A, data_of(7))
    bench.ack(1, LINE_A, 4)
    bench.req(2, OP_RD_SHARED, LINE_A, 9)
    assert bench.read(2, LINE_A, 9) == data_of(7)
    assert bench.final() == []
    assert bench.model.lines[LINE_A].holders_certain() == {2}


def test_grant_without_snooping_the_owner_fails():
    bench = Bench()
    own(bench, 1, LINE_A, 3)
    bench.req(2, OP_GET_OWN, LINE_A, 5)
    bench.grant(2, LINE_A, 5)
    assert any("not allowed" in error for error in bench.model.errors)


def test_get_ownership_snoops_owner_who_writes_back():
    bench = Bench()
    own(bench, 1, LINE_A, 3)
    bench.req(2, OP_GET_OWN, LINE_A, 5)
    tag = bench.snp(1, LINE_A)
    bench.srsp(1, tag, LINE_A, pending=True)
    bench.write_line(1, LINE_A, data_of(1), txn=6)
    bench.memory_write(LINE_A, data_of(1))
    bench.grant(2, LINE_A, 5)
    bench.ack(1, LINE_A, 6)
    assert bench.final() == []


def test_grant_before_the_pending_owner_writes_back_fails():
    bench = Bench()
    own(bench, 1, LINE_A, 3)
    bench.req(2, OP_GET_OWN, LINE_A, 5)
    tag = bench.snp(1, LINE_A)
    bench.srsp(1, tag, LINE_A, pending=True)
    bench.grant(2, LINE_A, 5)
    assert bench.model.errors


def test_release_racing_a_request_either_order():
    for snooped in (False, True):
        bench = Bench()
        own(bench, 1, LINE_A, 3)
        bench.req(1, OP_RELEASE, LINE_A, 4)
        bench.req(2, OP_GET_OWN, LINE_A, 5)
        if snooped:
            tag = bench.snp(1, LINE_A)
            bench.srsp(1, tag, LINE_A, pending=True)
        bench.grant(2, LINE_A, 5)
        assert bench.final() == [], snooped


def test_read_shared_then_get_ownership_snoops_every_sharer():
    bench = Bench()
    for agent in (0, 1, 2):
        bench.req(agent, OP_RD_SHARED, LINE_A, 10 + agent)
        bench.read(agent, LINE_A, 10 + agent)
    bench.req(3, OP_GET_OWN, LINE_A, 20)
    tags = {agent: bench.snp(agent, LINE_A) for agent in (0, 1)}
    for agent, tag in tags.items():
        bench.srsp(agent, tag, LINE_A, pending=False)
    bench.grant(3, LINE_A, 20)
    assert any("not allowed" in error for error in bench.model.errors)


def test_every_sharer_snooped_passes():
    bench = Bench()
    for agent in (0, 1, 2):
        bench.req(agent, OP_RD_SHARED, LINE_A, 10 + agent)
        bench.read(agent, LINE_A, 10 + agent)
    bench.req(0, OP_GET_OWN, LINE_A, 20)
    tags = {agent: bench.snp(agent, LINE_A) for agent in (1, 2)}
    for agent, tag in tags.items():
        bench.srsp(agent, tag, LINE_A, pending=agent == 2)
    bench.grant(0, LINE_A, 20)
    assert bench.final() == []
    assert bench.model.lines[LINE_A].owners() == {0}


# MEMORY ORDERING
def test_read_before_the_write_response_fails():
    bench = Bench()
    own(bench, 1, LINE_A, 3)
    bench.write_line(1, LINE_A, data_of(9), txn=4)
    bench.step()
    bench.model.mem_aw(bench.cycle, 0, LINE_A)
    bench.model.mem_w(bench.cycle, 0, FULL_MASK, data_of(9))
    bench.writes = 1
    bench.req(2, OP_RD_ONCE, LINE_A, 8)
    bench.read(2, LINE_A, 8)
    assert any("AR" in error for error in bench.model.errors)


def test_read_data_must_be_the_memory_data():
    bench = Bench()
    bench.req(2, OP_RD_ONCE, LINE_A, 8)
    bench.read(2, LINE_A, 8, corrupt=True)
    assert bench.model.errors


def test_owner_read_once_may_see_its_own_write_either_way():
    bench = Bench()
    own(bench, 1, LINE_A, 3)
    bench.write_line(1, LINE_A, data_of(2), txn=4)
    bench.req(1, OP_RD_ONCE, LINE_A, 5)
    bench.read(1, LINE_A, 5)
    bench.memory_write(LINE_A, data_of(2))
    bench.ack(1, LINE_A, 4)
    assert bench.final() == []


def test_memory_write_with_wrong_bytes_fails():
    bench = Bench()
    own(bench, 1, LINE_A, 3)
    bench.write_line(1, LINE_A, data_of(2), txn=4)
    bench.memory_write(LINE_A, data_of(3))
    assert bench.model.errors


# WRITE-ACKS AND ERRORS
def test_write_acks_out_of_order_fail():
    bench = Bench()
    own(bench, 1, LINE_A, 3)
    own(bench, 1, LINE_B, 4)
    bench.write_line(1, LINE_A, data_of(1), txn=5, domain=1, seq=0)
    bench.write_line(1, LINE_B, data_of(2), txn=6, domain=1, seq=1)
    bench.memory_write(LINE_A, data_of(1))
    bench.memory_write(LINE_B, data_of(2))
    bench.ack(1, LINE_B, 6, domain=1, seq=1)
    assert any("H9" in error for error in bench.model.errors)


def test_stale_write_line_gets_an_error_ack():
    bench = Bench()
    bench.write_line(0, LINE_A, data_of(4), txn=7)
    bench.ack(0, LINE_A, 7, err=True)
    assert bench.final() == []


def test_stale_write_line_acknowledged_ok_fails():
    bench = Bench()
    bench.write_line(0, LINE_A, data_of(4), txn=7)
    bench.ack(0, LINE_A, 7)
    assert bench.model.errors


def test_parity_error_ends_ownership_without_a_write():
    bench = Bench()
    own(bench, 0, LINE_A, 3)
    bench.write_line(0, LINE_A, data_of(4), txn=7, bad_beat=1)
    bench.ack(0, LINE_A, 7, err=True)
    bench.req(2, OP_GET_OWN, LINE_A, 9)
    bench.grant(2, LINE_A, 9)
    assert bench.final() == []
    assert bench.model.stats["err_acks"] == 1


def test_refusal_covers_later_ordered_writes_of_the_domain():
    bench = Bench()
    own(bench, 0, LINE_A, 3)
    own(bench, 0, LINE_B, 4)
    bench.write_line(0, 0xC000, data_of(1), txn=5, ordered=True, domain=3, seq=0)
    bench.write_line(0, LINE_A, data_of(2), txn=6, ordered=True, domain=3, seq=1)
    bench.write_line(0, LINE_B, data_of(3), txn=7, ordered=False, domain=3, seq=2)
    bench.memory_write(LINE_B, data_of(3))
    bench.ack(0, 0xC000, 5, err=True, domain=3, seq=0)
    bench.ack(0, LINE_A, 6, err=True, domain=3, seq=1)
    bench.ack(0, LINE_B, 7, domain=3, seq=2)
    assert bench.final() == []


def test_refused_write_written_to_memory_fails():
    bench = Bench()
    own(bench, 0, LINE_A, 3)
    bench.write_line(0, 0xC000, data_of(1), txn=5, ordered=True, domain=3, seq=0)
    bench.write_line(0, LINE_A, data_of(2), txn=6, ordered=True, domain=3, seq=1)
    bench.memory_write(LINE_A, data_of(2))
    assert bench.model.errors


# WAITS
def test_get_ownership_from_the_owner_waits_for_its_release():
    bench = Bench()
    own(bench, 0, LINE_A, 3)
    bench.req(0, OP_GET_OWN, LINE_A, 4)
    bench.grant(0, LINE_A, 4)
    assert bench.model.errors
    bench = Bench()
    own(bench, 0, LINE_A, 3)
    bench.req(0, OP_GET_OWN, LINE_A, 4)
    bench.req(0, OP_RELEASE, LINE_A, 5)
    bench.grant(0, LINE_A, 4)
    assert bench.final() == []


def test_missing_answer_is_reported():
    bench = Bench()
    bench.req(1, OP_RD_UNIQUE, LINE_A, 3)
    assert any("never answered" in error for error in bench.final())


# EVICTION
def set_mates(count, base=0x10_0000):
    return [base + index * 0x10000 for index in range(count)]


def test_eviction_only_when_the_set_is_full():
    bench = Bench()
    lines = set_mates(9)
    for number, line in enumerate(lines[:8]):
        own(bench, 1, line, number)
    bench.req(2, OP_GET_OWN, lines[8], 40)
    tag = bench.snp(1, lines[3])
    bench.srsp(1, tag, lines[3], pending=False)
    bench.grant(2, lines[8], 40)
    assert bench.final() == []

    bench = Bench()
    for number, line in enumerate(lines[:7]):
        own(bench, 1, line, number)
    bench.req(2, OP_GET_OWN, lines[8], 40)
    bench.snp(1, lines[3])
    assert bench.model.errors


# LINK-DOWN
def test_link_down_of_a_pending_owner_frees_the_waiting_request():
    bench = Bench()
    own(bench, 1, LINE_A, 3)
    bench.req(2, OP_GET_OWN, LINE_A, 5)
    tag = bench.snp(1, LINE_A)
    bench.srsp(1, tag, LINE_A, pending=True)
    bench.step()
    bench.model.link_down(bench.cycle, 1)
    bench.grant(2, LINE_A, 5)
    assert bench.final() == []


def test_write_line_in_flight_at_link_down_may_land_or_not():
    for landed in (False, True):
        bench = Bench()
        own(bench, 1, LINE_A, 3)
        bench.write_line(1, LINE_A, data_of(6), txn=4)
        bench.step()
        bench.model.link_down(bench.cycle, 1)
        if landed:
            bench.memory_write(LINE_A, data_of(6))
        bench.req(2, OP_RD_ONCE, LINE_A, 5)
        bench.read(2, LINE_A, 5)
        assert bench.final() == [], landed


# AGENT STATES
def test_single_writer_check():
    errors = []
    check_single_writer(1, {0: {LINE_A: "M"}, 1: {LINE_A: "S"}}, errors)
    assert errors
    errors = []
    check_single_writer(1, {0: {LINE_A: "S"}, 1: {LINE_A: "S"}, 2: {LINE_B: "M"}}, errors)
    assert errors == []


def test_copy_unknown_to_the_home_is_reported():
    bench = Bench()
    own(bench, 1, LINE_A, 3)
    bench.model.check_copies(bench.cycle, {1: {LINE_A: "M"}})
    assert bench.model.errors == []
    bench.model.check_copies(bench.cycle, {2: {LINE_A: "S"}})
    assert bench.model.errors


def test_owner_read_once_decided_before_its_write_may_read_after_the_address():
    bench = Bench()
    own(bench, 1, LINE_A, 3)
    bench.req(1, OP_RD_ONCE, LINE_A, 5)
    bench.write_line(1, LINE_A, data_of(2), txn=4)
    bench.step()
    bench.model.mem_aw(bench.cycle, 0, LINE_A)
    bench.model.mem_w(bench.cycle, 0, FULL_MASK, data_of(2))
    bench.writes = 1
    bench.read(1, LINE_A, 5)
    assert bench.model.errors == []
    bench.req(2, OP_RD_ONCE, LINE_A, 6)
    bench.read(2, LINE_A, 6)
    assert bench.model.errors, "a read of another agent must wait for the write response"
