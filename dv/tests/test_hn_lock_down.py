import cocotb

from dv.env.hn_credits import give_back, hold
from dv.env.hn_ext import ExtEnv
from dv.env.hn_scenarios import quiet_cpus
from dv.model.hn_flit import LINE_BYTES, OP_LOCK, OP_LOCK_GRANT

LIMIT_US = 200
WINDOW_PAGE = 0x7E00
LOCK_LINE = (WINDOW_PAGE << 12) + LINE_BYTES * 5
HOLDER, WAITER = 1, 2
REFUSED = 50  # lock errors queued for the waiter, past its answer queue and its REQ credits
STOPPED = 100  # cycles with the waiter's lock messages not taken, showing its answer queue full
REJOIN = 5  # cycles from the holder's request falling to it rising again
# Walk bound of 8,240 cycles from the link going down, which the holder's request back high after 5 cycles
# does not extend, plus 32 cycles for the handshake's registers.
UP_LIMIT = 8240 + 32
GRANT_WAIT = 2000  # cycles from the waiter's credits coming back to its lock-grant
CALM = {"credit_stall": 0.0, "send_stall": 0.0, "mem_ready_stall": 0.0, "mem_valid_stall": 0.0, "interleave": 0.0}


def lock_grants(env, agent, since):
    return [(cycle, msg) for cycle, _, msg in env.core.flits("rsp", agent=agent, since=since)
            if msg.op == OP_LOCK_GRANT]


async def taken_stopped(env, port):
    """Waits until the waiter has lock messages queued and no REQ credit comes back for STOPPED cycles."""
    quiet_since, pulses = env.cycle, port.pulses["acq"]
    for _ in range(2000):
        await env.step()
        if port.pulses["acq"] != pulses or not port.acq_q:
            quiet_since, pulses = env.cycle, port.pulses["acq"]
        elif env.cycle - quiet_since >= STOPPED:
            return
    raise AssertionError(f"the lock unit kept taking agent {port.index}'s lock messages with its RSP credits held")


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def hand_off_to_full_answer_queue(dut):
    """The holder's link-down hands its lock to a waiter whose answer queue is full: the link comes back in bound."""
    env = ExtEnv(dut, seed=501, **CALM)
    await env.start()
    quiet_cpus(env)
    await env.set_lock_window(WINDOW_PAGE, WINDOW_PAGE)
    holder, waiter = env.client(HOLDER), env.client(WAITER)
    hport, wport = env.ports[HOLDER], env.ports[WAITER]

    # Holder takes the lock, the waiter queues behind it.
    ticket = holder.lock(LOCK_LINE)
    await env.wait_for(lambda: ticket["grant"] is not None, 100, "the holder's lock-grant")
    assert not ticket["grant"][3], "lock refused inside the window"
    waiting = waiter.lock(LOCK_LINE)
    await env.wait_for(lambda: env.core.flits("req", agent=WAITER, op=OP_LOCK, line=LOCK_LINE), 100,
                       "the waiter's lock on the REQ pins")
    await env.cycles(20)
    assert waiting["grant"] is None, "the waiter got the lock while the holder holds it"

    # The waiter takes no RSP flit and fills its answer queue with lock errors.
    await env.wait_for(lambda: not wport.owed["rsp"], 200, f"agent {WAITER}'s RSP credits returned")
    hold(env.core, WAITER, "rsp")
    credits = wport.pulses["acq"]
    refused = [waiter.lock(LOCK_LINE) for _ in range(REFUSED)]
    await taken_stopped(env, wport)
    taken = wport.pulses["acq"] - credits
    seen = len(lock_grants(env, WAITER, 0))
    dut._log.info("agent %d: %d of %d lock errors taken, %d lock-grants out before its credits ran out, %d lock "
                  "messages still queued at the agent", WAITER, taken, REFUSED, seen, len(wport.acq_q))
    assert taken < REFUSED, "every lock error was taken, so the answer queue never filled"

    # Holder's link request falls and rises again 5 cycles later.
    ups = len(env.core.ups[HOLDER])
    hport.drop()
    await env.wait_for(lambda: not hport.up, 10, "the holder's link down")
    down = env.core.downs[HOLDER][-1][0]
    hport.rejoin(env.cycle + REJOIN)
    since = env.cycle
    # The waiter's queued lock messages cannot move while it holds its credits, so the cycle watchdog is
    # held off for this wait, which has a bound of its own.
    while len(env.core.ups[HOLDER]) == ups and env.cycle - down < UP_LIMIT:
        env.core.last_progress = env.cycle
        await env.step()
    if len(env.core.ups[HOLDER]) == ups:
        status = await env.reg("LINK_STATUS")
        raise AssertionError(f"agent {HOLDER}'s acknowledge still low {env.cycle - down} cycles after its link went "
                             f"down, bound {UP_LIMIT}; LINK_STATUS {status:#x}, agent {WAITER} holds its RSP "
                             f"credits with {len(wport.acq_q)} lock messages queued")
    back = env.core.ups[HOLDER][-1]
    status = await env.reg("LINK_STATUS")
    dut._log.info("agent %d down at %d, acknowledge back at %d (%d cycles), LINK_STATUS %#x", HOLDER, down, back,
                  back - down, status)
    assert status & (1 << (16 + HOLDER)) == 0, f"LINK_STATUS {status:#x} shows link-down work of agent {HOLDER}"
    assert not lock_grants(env, WAITER, since), "a lock-grant reached the waiter with no RSP credit at the home"

    # The waiter takes RSP flits again. Its kept lock-grant leaves ahead of the answers to every message
    # decided after the link-down, the first of which is a lock from the holder and queues behind its own
    # node. That message is one the unit had not taken before the link-down's answers were out, or later.
    give_back(env.core, WAITER, "rsp")
    await env.wait_for(lambda: waiting["grant"] is not None and
                       sum(t["grant"] is None for t in refused) <= 1, GRANT_WAIT,
                       "the waiter's lock-grant and its lock errors")
    await env.cycles(20)
    cycle, _, _, err = waiting["grant"]
    assert not err, "the hand-off lock-grant carries err"
    queued = [number for number, t in enumerate(refused) if t["grant"] is None]
    assert len(queued) == 1, f"{len(queued)} of the waiter's later locks unanswered, one queues behind its own node"
    relock = refused[queued[0]]
    before, after = refused[:queued[0]], refused[queued[0] + 1:]
    dut._log.info("hand-off lock-grant at %d; lock %d of %d queued behind the waiter's own node (%d answered before "
                  "the link-down, %d taken); lock errors answered from %d to %d", cycle, queued[0], REFUSED, seen,
                  taken, min(t["grant"][0] for t in before + after), max(t["grant"][0] for t in before + after))
    assert seen <= queued[0] <= taken, \
        f"lock {queued[0]} queued behind the holder's node, but only locks {seen} to {taken} were undecided at the " \
        f"link-down"
    assert all(t["grant"][3] for t in before + after), "a lock of an agent that already waits was granted"
    late = [t["grant"][0] for t in before if t["grant"][0] > cycle]
    assert not late, f"{len(late)} lock errors decided before the link-down answered after the kept lock-grant"
    early = [t["grant"][0] for t in after if t["grant"][0] < cycle]
    assert not early, f"lock errors decided after the link-down answered at {early}, ahead of the kept lock-grant " \
                      f"at {cycle}"

    # The lock goes on from the waiter to its own second node.
    waiter.unlock(LOCK_LINE)
    await env.wait_for(lambda: relock["grant"] is not None, 100, "the second lock-grant after the unlock")
    assert not relock["grant"][3], "the lock queued behind the holder's own node was refused"
    waiter.unlock(LOCK_LINE)
    await env.wait_for(env.locks.settled, 500, "every decided lock-grant seen")
    await env.cycles(8)
    await env.clear_faults()
    await env.finish()
