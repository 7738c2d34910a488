from dv.model import bridge as bm
from dv.model.flit import OP_GET_OWN, OP_GRANT

WINDOW_CHANGE_LIMIT = 2000
WRITES_IN_FLIGHT = 48


def writes_in_flight(flits, lines, aw_count, b_count):
    """Get-ownerships of lines without their grant, and AW handshakes without their B."""
    asked = sum(1 for _, msg in flits.messages("req", OP_GET_OWN) if msg.line in lines)
    granted = sum(1 for _, msg in flits.messages("rsp", OP_GRANT) if msg.line in lines)
    return asked - granted, aw_count - b_count


async def timed_apply(env, in_flight):
    """Writes CMD.apply; returns the cycles until STATE shows it done, and the load at the write."""
    before = in_flight()
    start = env.fabric.now()
    await env.reg_write(bm.REG_CMD, bm.CMD_APPLY)
    loaded = tuple(min(pair) for pair in zip(before, in_flight()))
    if min(loaded) < WRITES_IN_FLIGHT:
        env.error(f"{loaded[0]} get-ownerships and {loaded[1]} AWs without B outstanding at "
                  f"CMD.apply, {WRITES_IN_FLIGHT} wanted")
    status = bm.APPLY_BUSY
    while status == bm.APPLY_BUSY and env.fabric.now() - start <= 2 * WINDOW_CHANGE_LIMIT:
        status = (await env.reg_read(bm.REG_STATE) >> 4) & 7
    took = env.fabric.now() - start
    if status != bm.APPLY_DONE:
        env.error(f"apply status {status} {took} cycles after CMD.apply, DONE expected")
    elif await env._active_matches_shadow():
        env.model.apply()
    else:
        env.error("active configuration differs from the shadow after the apply")
    return took, loaded
