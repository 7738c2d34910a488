from dv.model.hn_agents import AgentPort, BridgeAgent, CpuAgent
from dv.model.hn_flit import (
    OP_GET_OWN,
    OP_GRANT,
    OP_RD_SHARED,
    OP_RD_UNIQUE,
    OP_RELEASE,
    OP_SNP_INV,
    OP_SNP_RSP,
    OP_WR_LINE,
    Msg,
    beat_vector,
    decode,
    flit_with_parity,
    line_halves,
)

LINE = 0x2000
IDLE = {"link_ack": 1, "req_crd": 0, "dati_crd": 0, "srsp_crd": 0, "snp_valid": 0, "rsp_valid": 0, "dato_valid": 0}


def up_port(**options):
    port = AgentPort(1, 3, **options)
    port.transmit(0)
    port.receive(1, IDLE)
    assert port.up
    return port


def flit_pins(channel, msg):
    flit, parity = flit_with_parity(msg)
    return dict(IDLE, **{f"{channel}_valid": 1, f"{channel}_flit": flit, f"{channel}_par": parity})


def sent(port, cycle):
    """Flits the port drives in one cycle, with every home credit it could want."""
    port.held = dict.fromkeys(port.held, 10)
    drive = port.transmit(cycle)
    return {name: drive[name] for name in ("req", "dati", "srsp") if drive[name] is not None}


# LINK AND CREDITS
def test_flit_without_credit_is_reported():
    port = up_port(grants={"snp": 0, "rsp": 1, "dato": 1})
    port.receive(2, flit_pins("snp", Msg(OP_SNP_INV, txn=1, addr=LINE)))
    assert any("without a snp credit" in error for error in port.errors)


def test_acknowledge_without_request_is_reported():
    port = AgentPort(2, 3)
    port.receive(0, IDLE)
    assert any("request was low" in error for error in port.errors)


def test_too_many_credits_are_reported():
    port = up_port()
    for cycle in range(17):
        port.receive(2 + cycle, dict(IDLE, srsp_crd=1))
    assert any("more srsp credits" in error for error in port.errors)


def test_bad_parity_from_the_home_is_reported():
    port = up_port()
    pins = flit_pins("rsp", Msg(OP_GRANT, txn=1, addr=LINE))
    pins["rsp_par"] ^= 4
    port.on_rsp = lambda now, msg: None
    port.home_held["rsp"] = 1
    port.receive(2, pins)
    assert any("bad parity" in error for error in port.errors)


# CPU AGENT RULES
def cpu_with_port():
    port = up_port()
    cpu = CpuAgent(port, 5)
    port.home_held = dict.fromkeys(port.home_held, 8)
    return cpu, port


def deliver_data(port, txn, data, cycle=10):
    for beat, half in enumerate(line_halves(data)):
        hdr, hpar, half, dpar = beat_vector(txn, beat, False, half)
        port.receive(cycle + beat, dict(IDLE, dato_valid=1, dato_hdr=hdr, dato_hpar=hpar, dato_data=half,
                                        dato_dpar=dpar))


def test_snooped_read_shared_keeps_no_copy():
    cpu, port = cpu_with_port()
    cpu.request(OP_RD_SHARED, LINE)
    txn = decode(sent(port, 3)["req"][0])[0].txn
    port.receive(4, flit_pins("snp", Msg(OP_SNP_INV, txn=9, addr=LINE)))
    deliver_data(port, txn, bytes(64))
    assert LINE not in cpu.cache
    answer = decode(sent(port, 20)["srsp"][0])[0]
    assert answer.op == OP_SNP_RSP and answer.txn == 9


def test_owner_writes_back_and_answers_pending():
    cpu, port = cpu_with_port()
    cpu.cache[LINE] = ["M", bytes(range(64)), True]
    port.receive(4, flit_pins("snp", Msg(OP_SNP_INV, txn=7, addr=LINE)))
    flits = sent(port, 5)
    assert decode(flits["srsp"][0])[0].pending
    assert decode(flits["req"][0])[0].op == OP_WR_LINE and LINE not in cpu.cache


def test_upgrade_snooped_before_its_grant_is_released():
    cpu, port = cpu_with_port()
    cpu.cache[LINE] = ["S", bytes(64), False]
    cpu.request(OP_GET_OWN, LINE, new_data=bytes([1]) * 64)
    txn = decode(sent(port, 3)["req"][0])[0].txn
    port.receive(4, flit_pins("snp", Msg(OP_SNP_INV, txn=7, addr=LINE)))
    assert decode(sent(port, 5)["srsp"][0])[0].pending
    port.receive(6, flit_pins("rsp", Msg(OP_GRANT, txn=txn, addr=LINE)))
    assert decode(sent(port, 7)["req"][0])[0].op == OP_RELEASE
    assert LINE not in cpu.cache


def test_read_unique_snooped_before_its_data_writes_back():
    cpu, port = cpu_with_port()
    cpu.request(OP_RD_UNIQUE, LINE)
    txn = decode(sent(port, 3)["req"][0])[0].txn
    port.receive(4, flit_pins("snp", Msg(OP_SNP_INV, txn=7, addr=LINE)))
    deliver_data(port, txn, bytes(64))
    flits = sent(port, 20)
    assert decode(flits["srsp"][0])[0].pending and decode(flits["req"][0])[0].op == OP_WR_LINE


# BRIDGE AGENT
def test_bridge_snoop_table():
    port = up_port()
    bridge = BridgeAgent(port, 5)
    port.home_held = dict.fromkeys(port.home_held, 8)
    first = bridge.write(LINE, bytes(64), domain=1)
    second = bridge.write(LINE + 64, bytes(64), domain=1)
    bridge.tick(2)
    txns = [decode(sent(port, 3 + n)["req"][0])[0].txn for n in range(2)]
    port.receive(6, flit_pins("rsp", Msg(OP_GRANT, txn=txns[1], addr=LINE + 64)))
    port.receive(7, flit_pins("snp", Msg(OP_SNP_INV, txn=4, addr=LINE + 64)))
    assert not decode(sent(port, 8)["srsp"][0])[0].pending, "an owner behind the head gives the line up"
    assert second["state"] == "wait" and first["state"] == "asked"
    port.receive(9, flit_pins("snp", Msg(OP_SNP_INV, txn=5, addr=LINE)))
    assert decode(sent(port, 10)["srsp"][0])[0].pending and first["snooped"]
