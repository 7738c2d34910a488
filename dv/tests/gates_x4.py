import cocotb
from cocotb.triggers import ClockCycles

from dv.env import env as x1
from dv.env.env_x4 import INJECTION_PINS, PORTS, X4Env
from dv.env.fabric import FlitLog
from dv.model.flit import OP_GET_OWN
from dv.tests.gates_common import check_outputs_after_reset

LIMIT_US = 400
PREFIXES = [f"s{port}_axi_" for port in range(PORTS)]


# The reset check runs first, while the netlist still holds its power-up unknowns
@cocotb.test(timeout_time=20, timeout_unit="us")
async def control_outputs_known_after_reset(dut):
    pins = [tuple(f"s{port}_{name}" for name in names)
            for port in range(PORTS) for names in INJECTION_PINS.values()]
    await check_outputs_after_reset(dut, PREFIXES, pins, x1.NO_INDEX, x1.CLK_NS)


@cocotb.test(timeout_time=LIMIT_US, timeout_unit="us")
async def line_writes_reads_and_snoops(dut):
    env = X4Env(dut, seed=191)
    await env.start()
    flits = FlitLog(env.fabric)
    cpus = [env.add_cpu(agent) for agent in range(1, 9)]
    lines = {port: [0x70_0000 * (port + 1) + 64 * number for number in range(4)]
             for port in range(PORTS)}
    checked = [line for port_lines in lines.values() for line in port_lines[:3]]
    shared = [port_lines[3] for port_lines in lines.values()]
    env.shared_lines = set(shared)

    # A CPU asks for each line just after the bridge, so the home snoops the bridge
    def on_flit(cycle, channel, what):
        if channel != "req" or what.op != OP_GET_OWN:
            return
        if what.line in checked:
            cpus[checked.index(what.line) % 8].read(what.line)
        elif what.line in shared:
            cpus[shared.index(what.line) + 4].write(what.line + 48, env.random_bytes(16))

    env.fabric.link.on_flit.append(on_flit)
    for port in range(PORTS):
        for number, line in enumerate(lines[port]):
            env.write(awid=number, addr=line, length=4, port=port)
    await env.wait_all()

    # Full-line reads of the written lines, with CPU write-backs of the shared ones
    for port in range(PORTS):
        for number, line in enumerate(lines[port][:3]):
            env.read(arid=8 + number, addr=line, length=4, port=port)
    for number, line in enumerate(shared):
        cpus[number + 4].writeback(line)
    await env.wait_all()
    await env.fabric.wait_for(lambda: all(cpu.idle() for cpu in cpus), 20000, "CPU programs")
    await ClockCycles(dut.clk, 20)

    snoops = len(flits.messages("snp"))
    env.log.info("%d snoops reached the bridge", snoops)
    if not snoops:
        env.error("no snoop reached the bridge")
    env.check_memory()
    await env.finish()
