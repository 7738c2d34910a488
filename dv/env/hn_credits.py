from dv.env.hn_ext import TRK_CAP_BASE, WR_CAP_BASE, ExtEnv
from dv.env.hn_scenarios import quiet_cpus
from dv.model.hn_flit import (
    LINE_BYTES,
    OP_GET_OWN,
    OP_GRANT,
    OP_RD_ONCE,
    OP_RD_SHARED,
    OP_RD_UNIQUE,
    OP_SNP_INV,
    OP_WR_ACK,
    OP_WR_LINE,
    decode,
)

READ_OPS = (OP_RD_ONCE, OP_RD_SHARED, OP_RD_UNIQUE)
OUT_POOLS = ("snp", "rsp", "dato")
CALM = {"credit_stall": 0.0, "send_stall": 0.0, "mem_ready_stall": 0.0, "mem_valid_stall": 0.0, "interleave": 0.0}


# CAPS SHARED OUT
async def capped_env(dut, seed, cap, snp_timeout, tick_div, **options):
    """Every agent's TRK_CAP and WR_CAP at cap, the snoop timeout and prescaler set, no random
    stalls and no traffic but the test's."""
    env = ExtEnv(dut, seed=seed, **CALM, **options)
    await env.start()
    quiet_cpus(env)
    for a in range(len(env.ports)):
        await env.write(TRK_CAP_BASE + 4 * a, cap)
        await env.write(WR_CAP_BASE + 4 * a, cap)
    await env.set_reg("SNP_TIMEOUT", snp_timeout)
    await env.set_reg("TICK_DIV", tick_div)
    # The reset prescaler period of 256 cycles ends before the new one applies.
    await env.cycles(300)
    return env


# CREDIT HOLD OF ONE AGENT
def hold(core, agent, pool):
    """From the next cycle on the agent returns no credit of pool; pulses it owes are kept back."""
    assert pool in OUT_POOLS, f"{pool} is not a credit pool the agent grants"
    core.credit_hold[agent].add(pool)


def give_back(core, agent, pool):
    """The agent returns the credits of pool again, those it kept back included, at most one per cycle."""
    core.credit_hold[agent].discard(pool)


def home_holds(core, agent, pool):
    """Credits of pool that the home holds for the agent, as the agent counts them."""
    return core.ports[agent].home_held[pool]


# ANSWERS SEEN AT THE PINS
def answers(core, agent, since=0, until=None, start=0):
    """Every request of the agent sent in [since, until), with the cycle of its answer or None.

    Each record has kind (grant, read or ack), op, line, sent and done. A read is done at its second
    beat, a get-ownership at its grant and a write-line at its write-ack.
    """
    reqs, writes, found = {}, [], []
    for cycle, a, channel, what in core.flit_log[start:]:
        if a != agent:
            continue
        if channel == "req":
            msg = decode(what)[0]
            record = {"op": msg.op, "line": msg.line, "txn": msg.txn, "sent": cycle, "done": None, "beats": 0}
            if msg.op == OP_GET_OWN:
                record["kind"] = "grant"
            elif msg.op in READ_OPS:
                record["kind"] = "read"
            elif msg.op == OP_WR_LINE:
                record["kind"] = "ack"
                writes.append(record)
                found.append(record)
                continue
            else:
                continue
            reqs[msg.txn] = record
            found.append(record)
        elif channel == "rsp" and what.op == OP_GRANT:
            record = reqs.pop(what.txn, None)
            if record is not None:
                record["done"] = cycle
        elif channel == "rsp" and what.op == OP_WR_ACK:
            record = next((w for w in writes if w["txn"] == what.txn), None)
            if record is not None:
                writes.remove(record)
                record["done"] = cycle
        elif channel == "dato":
            record = reqs.get(what[0])
            if record is not None:
                record["beats"] += 1
                if record["beats"] == 2:
                    record["done"] = cycle
                    del reqs[what[0]]
    return [r for r in found if r["sent"] >= since and (until is None or r["sent"] < until)]


def latencies(records, kind=None):
    return [r["done"] - r["sent"] for r in records if r["done"] is not None and (kind is None or r["kind"] == kind)]


def first_snoop(core, agent, line, since):
    """Cycle of the first snoop of line to agent at or after since, or None."""
    return next((cycle for cycle, a, msg in core.flits("snp", agent=agent, op=OP_SNP_INV, line=line, since=since)),
                None)


def figures(values):
    """(count, mean, max) of a list of cycle counts; mean and max are None for an empty list."""
    if not values:
        return 0, None, None
    return len(values), round(sum(values) / len(values), 1), max(values)


def show(values):
    count, mean, most = figures(values)
    return f"{count} answered" if not count else f"{count} answered, mean {mean}, max {most}"


# FRESH LINES
class LinePool:
    """Lines that no earlier step touched, three lines apart so that they spread over sets."""

    def __init__(self, base):
        self.next = base

    def take(self, count=1):
        taken = [self.next + 3 * LINE_BYTES * number for number in range(count)]
        self.next += 3 * LINE_BYTES * count
        return taken


def line_data(number):
    return bytes([number & 0xFF]) * LINE_BYTES

