import cocotb

from dv.env.hn_ext import HFC
from dv.env.hn_scenarios import quiet_cpus
from dv.env.hn_sweep import Sweep, SweepEnv, check_sweep, until

LIMIT_US = 600
CPUS = (1, 2, 3)
FLIT_BITS = 256
SRSP_CREDIT_LAG = 4  # cycles from a snoop response on the pins to its credit

# A payload and a parity bit of an SRSP flit, and of a DAT in beat's header
SRSP_BITS = (3, FLIT_BITS + 9)
DATI_HEADER_BITS = (288 + 1, 288 + 16)


# CREDITS OF A FLIT DROPPED FOR ITS HEADER
class CreditLog:
    """Cycles of one agent's credit pulses of one pool, as the agent counts them while its link is up."""

    def __init__(self, env, agent, pool):
        self.port = env.ports[agent]
        self.pool = pool
        self.pulses = []
        self.receive = self.port.receive
        self.port.receive = self._counted

    def _counted(self, now, pins):
        before = self.port.pulses[self.pool]
        self.receive(now, pins)
        if self.port.pulses[self.pool] > before:
            self.pulses.append(now)

    def stop(self):
        self.port.receive = self.receive


@cocotb.test(timeout_time=LIMIT_US * 2, timeout_unit="us")
async def no_credit_for_a_dropped_header(dut):
    """An SRSP flit or a DAT in beat with one header bit flipped returns no credit before its link goes down."""
    env = SweepEnv(dut, seed=171, model=False, send_stall=0.0)
    await env.start()
    quiet_cpus(env)
    sweep = Sweep(env, 0x1A0_0000)
    plan = [("srsp", "srsp", bit, HFC["SRSP_HDR_PAR"]) for bit in SRSP_BITS]
    plan += [("dati", "dati", bit, HFC["DATI_HDR_PAR"]) for bit in DATI_HEADER_BITS]
    wrong = []
    for agent in CPUS:
        # A good response first, whose credit comes back
        await sweep.ready(agent)
        prepare, fire = sweep.stimulus("srsp", agent)
        await prepare()
        log = CreditLog(env, agent, "srsp")
        since = env.cycle
        await fire()

        def sent():
            return [at for at, a, channel, _ in env.core.flit_log if a == agent and channel == "srsp" and at >= since]

        assert await until(env, sent, 400), f"agent {agent} sent no snoop response"
        await env.cycles(2 * SRSP_CREDIT_LAG)
        log.stop()
        if log.pulses != [sent()[0] + SRSP_CREDIT_LAG]:
            wrong.append(f"good SRSP of agent {agent} on the pins at {sent()[0]}: credit pulses at {log.pulses}")
        for channel, pool, bit, code in plan:
            await sweep.ready(agent)
            prepare, fire = sweep.stimulus(channel, agent)
            await prepare()
            log = CreditLog(env, agent, pool)
            ups = len(env.core.ups[agent])
            cycle = await sweep.flip(channel, agent, bit, code, agent, sweep.pin(channel, bit, agent), fire,
                                     down=True, fatal=True)
            log.stop()
            if cycle is None:
                continue
            # Pulses after the link came back are the fresh grants of the new link
            back = env.core.ups[agent][ups] if len(env.core.ups[agent]) > ups else None
            late = [at - cycle for at in log.pulses if at >= cycle and (back is None or at < back)]
            if late:
                wrong.append(f"{channel} bit {bit} agent {agent}: {pool} credit pulses {late} cycles after the flit")
    check_sweep(dut, env, sweep)
    assert not wrong, "SRSP and DAT in credits:\n" + "\n".join(wrong)
    await env.finish()
