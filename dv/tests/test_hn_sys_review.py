import cocotb

from dv.env.hn_scenarios import completed, own_line, set_mates
from dv.env.hn_sys_env import HnSysEnv
from dv.model import bridge as bm
from dv.model.hn_flit import NUM_WAYS, OP_GET_OWN, OP_GRANT, OP_RD_UNIQUE, RESP_SLVERR, set_of

LIMIT_US = 2000
WAY_LIMIT = 2000  # cycles allowed for the eviction of the one way that no request holds
QUIET = dict(credit_stall=0.0, send_stall=0.0)
REG_STATUS = 0x004
REG_LINK_STATUS = 0x008
REG_FAULT_STATUS = 0x030
REG_EVICT_COUNT = 0x054
HFC_MEM_BRESP = 9
HFC_STALE = 17  # a release-class message decided after its agent's link went down (H8)
BRIDGE_LINK_FAULTS = {19, 20, 21, 23, 24, 27}  # timeouts, protocol, lost link and error write-acks


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def eviction_of_a_line_owned_behind_an_older_write(dut):
    """The bridge owns line V behind an older write of its ID, and a CPU's new line in V's full set must evict V."""
    env = HnSysEnv(dut, seed=401, backpressure=0, gaps=0, core_options=QUIET)
    await env.start()
    cpu1, cpu2, cpu3 = env.cpu(1), env.cpu(2), env.cpu(3)
    mates = set_mates(NUM_WAYS + 1, base=0x90_0000)
    cpu_lines, victim, newcomer = mates[:NUM_WAYS - 1], mates[NUM_WAYS - 1], mates[NUM_WAYS]
    older = 0xA0_0040
    assert len({set_of(line) for line in mates}) == 1 and set_of(older) != set_of(victim)

    # CPU 2 owns the older write's line and holds back its write-back when snooped.
    await own_line(env, cpu2, older)
    cpu2.hold = {older}
    for line in cpu_lines:
        await own_line(env, cpu1, line)

    # One ID, so with the older write waiting for CPU 2 the bridge owns V and cannot commit it
    first = env.write(awid=3, addr=older, length=2)
    second = env.write(awid=3, addr=victim, length=2)
    await env.wait_for(lambda: env.core.flits("rsp", agent=0, op=OP_GRANT, line=victim), 3000,
                       "the bridge's grant of V")
    await env.wait_for(lambda: older in cpu2.deferred, 3000, "CPU 2 snooped for the older line")

    # CPU 1 asks again for its own lines, and each request waits for its release (H5) and holds its way
    for line in cpu_lines:
        assert cpu1.request(OP_GET_OWN, line, new_data=cpu1.cache[line][1])
    await env.cycles(60)
    since = env.core.cycle
    count = len(cpu3.completed)
    assert cpu3.request(OP_RD_UNIQUE, newcomer)
    try:
        await env.wait_for(lambda: env.core.snoops_of(victim, since), WAY_LIMIT, "a snoop of V")
        await completed(env, cpu3, OP_RD_UNIQUE, newcomer, count)
    except AssertionError:
        env.error(f"V, the one way of its full set that no request holds, was not evicted for the new line "
                  f"within {WAY_LIMIT} cycles; the new line's read-unique is "
                  f"{'still open' if newcomer in cpu3.outstanding else 'answered'}")
    snooped = {agent for _, agent in env.core.snoops_of(victim, since)}
    others = [line for line in cpu_lines if env.core.snoops_of(line, since)]
    answers = [msg for _, _, msg in env.core.flits("srsp", agent=0, line=victim, since=since)]
    dut._log.info("eviction of V snooped agents %s, bridge answered %s, other ways snooped %s", sorted(snooped),
                  ["PENDING" if msg.pending else "RETURNED" for msg in answers], [hex(line) for line in others])
    if snooped and snooped != {0}:
        env.error(f"the eviction of V snooped agents {sorted(snooped)}, the bridge alone owns it")
    if others:
        env.error(f"ways held by waiting requests were snooped: {[hex(line) for line in others]}")
    if snooped and (not answers or answers[0].pending):
        env.error("the bridge, owning V behind an older write, did not answer the eviction RETURNED")

    # The CPUs give their lines back and the bridge's writes finish in order
    for line in cpu_lines:
        cpu1.write_back(line)
    cpu2.unhold()
    await first.wait()
    await second.wait()
    if (first.bresp, second.bresp) != (bm.OKAY, bm.OKAY):
        env.error(f"BRESP {first.bresp} and {second.bresp}, OKAY expected for both")
    again = env.core.flits("req", agent=0, op=OP_GET_OWN, line=victim, since=since)
    if answers and not answers[0].pending and not again:
        env.error("the bridge did not ask for V again after giving it up")
    evictions = await env.hn_reg(REG_EVICT_COUNT)
    dut._log.info("EVICT_COUNT %d", evictions)
    if evictions < 1:
        env.error("EVICT_COUNT shows no eviction")
    await env.finish_system()


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def memory_write_error_behind_ordered_writes(dut):
    """A memory write of an ordered domain fails after later writes of the domain were issued (HN5)."""
    env = HnSysEnv(dut, seed=402, backpressure=0, gaps=0,
                   core_options=dict(latency=60, credit_stall=0.0, send_stall=0.0, mem_ready_stall=0.0,
                                     mem_valid_stall=0.0))
    env.allowed_faults |= BRIDGE_LINK_FAULTS
    env.checkers.strict_seq = False
    env.hn_expected_faults = {HFC_MEM_BRESP}
    env.hn_after_drop_faults = {HFC_STALE}
    await env.start()
    lines = [0xB0_0000 + 64 * number for number in range(16)]
    failing = 4
    env.core.memory.fail_write(RESP_SLVERR, lines[failing])
    domain = [env.write(awid=7, addr=line, length=2) for line in lines]
    other = [env.write(awid=8, addr=0xB1_0000 + 64 * number, length=2) for number in range(4)]

    def error_b():
        return [entry for entry in env.core.mem_b_log if entry[3] != 0]

    await env.wait_for(error_b, 4000, "the memory's error response")
    b_cycle = error_b()[0][0]
    env.core.model.stop(b_cycle)
    for handle in domain + other:
        handle.expect.resp = {bm.OKAY, bm.SLVERR}
    ports = env.core.ports
    await env.wait_for(lambda: not any(port.up or port.ack_seen for port in ports), 400, "every link down")
    down = env.core.cycle
    await env.wait_all(timeout_cycles=6000)
    await env.cycles(300)
    if any(port.ack_seen for port in ports):
        env.error("a link came up again before the home was reset")

    issued = [cycle for cycle, _ in env.core.aw_lines if cycle > b_cycle]
    later_ok = [hex(lines[index]) for index, handle in enumerate(domain)
                if index >= failing and handle.bresp == bm.OKAY]
    outcome = [bm.RESP_NAMES.get(handle.bresp) for handle in domain]
    dut._log.info("memory error B at cycle %d, every link down by %d, memory writes issued after it %d, BRESP of "
                  "the domain %s", b_cycle, down, len(issued), outcome)
    if len(issued) > 1:
        env.error(f"{len(issued)} memory writes issued after the error response, at most one allowed")
    if later_ok:
        env.error(f"writes of the domain at and after the failed one were answered OKAY: {later_ok}")
    status = await env.hn_reg(REG_STATUS)
    faults = await env.hn_reg(REG_FAULT_STATUS)
    links = await env.hn_reg(REG_LINK_STATUS)
    fatal = int(dut.hn_fault_fatal_o.value)
    if not (status >> 1) & 1 or not (faults >> HFC_MEM_BRESP) & 1 or not fatal or links & 0xF:
        env.error(f"after the memory error: STATUS {status:#x}, FAULT_STATUS {faults:#x}, LINK_STATUS {links:#x}, "
                  f"fault_fatal_o {fatal}")

    # Only a reset of the home brings the links back, and the bridge is reset to leave its safe state
    await env.reset_home()
    await env.reset(cycles=6, link_up=False)
    env.status_base = len(env.expected_faults)
    env.fatal_expected = False
    await env.wait_links(limit=4000)
    after = env.write(awid=7, addr=lines[failing + 1], length=2)
    read = env.read(arid=7, addr=lines[failing], length=2)
    await env.wait_all()
    if after.bresp != bm.OKAY or read.rresp != [bm.OKAY, bm.OKAY]:
        env.error(f"after both resets: BRESP {after.bresp}, RRESP {read.rresp}")
    await env.finish_system(check_status=False)
