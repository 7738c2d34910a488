import logging
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import AxiARSource, AxiAWSource, AxiBSink, AxiRSink, AxiWSource

from dv.env import env as x1
from dv.env.fabric import FabricAgent
from dv.model import bridge as bm
from dv.model.checkers import WriteCheckers
from dv.model.home import HomeModel

PORTS = 4
DATA_BYTES = 16
ID_BITS = 4
ID_COUNT = 1 << ID_BITS

INJECTION_PINS = {
    "aw": ("inj_aw_index", "inj_awaddr_par", "inj_awctl_par"),
    "w": ("inj_w_index", "inj_wdata_par", "inj_wstrb_par", "inj_wlast_par"),
    "ar": ("inj_ar_index", "inj_araddr_par", "inj_arctl_par"),
}

# QOS register fields
QOS_RESET = dict(weight=1, wr_trk=12, rd_trk=12, wr_slot=24, rd_slot=16)


def qos_value(weight, wr_trk, rd_trk, wr_slot, rd_slot):
    return weight | (wr_trk << 4) | (rd_trk << 10) | (wr_slot << 16) | (rd_slot << 24)


def random_burst(rng, base, span, **options):
    return x1.random_burst(rng, base, span, data_bytes=DATA_BYTES, **options)


def random_strobes(rng, length, **options):
    return x1.random_strobes(rng, length, data_bytes=DATA_BYTES, **options)


class PortSide:
    """Channel drivers and expectations of one AXI port."""

    def __init__(self, env, index):
        dut = env.dut
        self.index = index
        self.prefix = f"s{index}"
        bus = AxiBus.from_prefix(dut, f"s{index}_axi")
        reset = dict(reset=dut.rst_n, reset_active_level=False)
        self.aw_source = AxiAWSource(bus.write.aw, dut.clk, **reset)
        self.w_source = AxiWSource(bus.write.w, dut.clk, **reset)
        self.b_sink = AxiBSink(bus.write.b, dut.clk, **reset)
        self.ar_source = AxiARSource(bus.read.ar, dut.clk, **reset)
        self.r_sink = AxiRSink(bus.read.r, dut.clk, **reset)
        for channel in self.channels():
            channel.log.setLevel("WARNING")
        self.b_held = False
        self.r_held = False
        self.pin = {name: getattr(dut, f"s{index}_axi_{name}") for name in (
            "awvalid", "awready", "wvalid", "wready", "bvalid", "bready", "arvalid", "arready",
            "rvalid", "rready", "bid", "bresp", "rid", "rresp", "rlast", "rdata")}
        self.check = {name: getattr(dut, f"s{index}_{name}") for name in (
            "aw_count", "b_par_bad", "r_cpar_bad", "r_dpar_bad")}
        self.clear()

    def channels(self):
        return (self.aw_source, self.w_source, self.b_sink, self.ar_source, self.r_sink)

    def clear(self):
        self.aw_queued = 0
        self.w_queued = 0
        self.ar_queued = 0
        self.w_seen = 0
        self.aw_order = deque()
        self.ar_order = deque()
        self.w_bursts = deque()
        self.b_expect = {i: deque() for i in range(ID_COUNT)}
        self.r_expect = {i: deque() for i in range(ID_COUNT)}
        self.r_piece = None
        self.injections = {channel: deque() for channel in INJECTION_PINS}
        self.b_cycles = []
        self.r_beat_cycles = []
        self.b_par_bad_cycles = []  # B handshakes with wrong header parity at the pins
        self.r_par_bad_cycles = []  # R handshakes with wrong header or data parity at the pins
        self.w_first_cycle = None
        self.w_last_cycle = None

    def outstanding(self):
        waiting_b = sum(len(q) for q in self.b_expect.values())
        waiting_r = sum(len(q) for q in self.r_expect.values())
        return len(self.aw_order) + len(self.w_bursts) + waiting_b + len(self.ar_order) + waiting_r


class X4Env(x1.X1Env):
    """Four 128-bit ports over one home; the one-port environment's checks, per port."""

    data_bytes = DATA_BYTES

    def __init__(self, dut, seed=1, round_trip=60, credit_loop=60, backpressure=0.3, gaps=0.2,
                 home_options=None, checker_options=None, fabric_options=None):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.log = dut._log
        self.backpressure = backpressure
        self.gaps = gaps

        self.model = bm.BridgeModel(ports=PORTS, data_bytes=DATA_BYTES, id_bits=ID_BITS)
        self.home = HomeModel(seed=seed, round_trip=round_trip, credit_loop=credit_loop,
                              **(home_options or {}))
        self.fabric = FabricAgent(dut, dut.clk, dut.rst_n, self.home, period_ns=x1.CLK_NS,
                                  seed=seed, **(fabric_options or {}))
        self.checkers = WriteCheckers(self.home, data_bytes=DATA_BYTES, ports=PORTS,
                                      translate=self.model.translate, **(checker_options or {}))
        self.cpus = []
        self.line_versions = {}
        self.home.on_write.append(self._on_home_write)
        self.racy_reads = True  # reads with a data check may see writes that land after the AR
        self.races_seen = 0
        self.ports = [PortSide(self, p) for p in range(PORTS)]

        logging.getLogger("cocotb.apb_host.s_apb").addFilter(x1._quiet_filter)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk)
        self.apb.return_int = True
        self.apb.log.setLevel("WARNING")

        self.errors = []
        self.fault_events = []
        self.expected_faults = []
        self.allowed_faults = set()
        self.fatal_expected = False
        self.proto_allowed = 0
        self.status_base = 0
        self.notes = []
        self.error_domains = set()
        self.shared_lines = set()
        self.allow_pin_parity = False
        self.pins_only = False
        self.flit_cycles = {}
        self.cycle = 0
        self.last_progress = 0
        self.hang_cycles = x1.HANG_CYCLES
        self.monitor_task = None
        self.clock_task = None
        self.in_reset = True
        self._clear_traffic()

    def _clear_traffic(self):
        for side in getattr(self, "ports", []):
            side.clear()
        self.writes = []
        self.reads = []

    # BRING-UP
    async def start(self, reset_cycles=8, link=True):
        dut = self.dut
        # The clock starts low, so that no rising edge is sampled before the reset pin is driven
        self.clock_task = Clock(dut.clk, x1.CLK_NS, unit="ns").start(start_high=False)
        dut.rst_n.value = 0
        dut.clear_flags.value = 1
        self._drive_injection_idle()
        for p in range(PORTS):
            for name in ("awlock", "awcache", "awprot", "awqos", "arlock", "arcache", "arprot",
                         "arqos"):
                getattr(dut, f"s{p}_axi_{name}").value = 0
        self.fabric.start()
        self._set_pauses()
        await RisingEdge(dut.clk)
        dut.clear_flags.value = 0
        await ClockCycles(dut.clk, reset_cycles)
        dut.rst_n.value = 1
        self.in_reset = False
        self.last_progress = self.fabric.now()
        self.monitor_task = cocotb.start_soon(self._monitor())
        if link:
            await self.fabric.link_up(timeout_cycles=500)

    def _set_pauses(self):
        rng = random.Random(self.seed + 1)
        for side in self.ports:
            for source in (side.aw_source, side.w_source, side.ar_source):
                if self.gaps:
                    source.set_pause_generator(x1.pause_generator(rng, self.gaps))
                else:
                    source.clear_pause_generator()
            for sink, held in ((side.b_sink, side.b_held), (side.r_sink, side.r_held)):
                if held:
                    sink.clear_pause_generator()
                    sink.pause = True
                elif self.backpressure:
                    sink.set_pause_generator(x1.pause_generator(rng, self.backpressure))
                else:
                    sink.clear_pause_generator()
                    sink.pause = False

    def hold_ready(self, port, b=None, r=None):
        """Hold BREADY or RREADY of one port low (True) or let it follow the backpressure again."""
        side = self.ports[port]
        if b is not None:
            side.b_held = b
        if r is not None:
            side.r_held = r
        self._set_pauses()

    # PARITY INJECTION
    def _drive_injection_idle(self):
        for p in range(PORTS):
            for pins in INJECTION_PINS.values():
                getattr(self.dut, f"s{p}_{pins[0]}").value = x1.NO_INDEX
                for name in pins[1:]:
                    getattr(self.dut, f"s{p}_{name}").value = 0

    def _inject_port(self, port, channel, index, *masks):
        queue = self.ports[port].injections[channel]
        queue.append((index, masks))
        if len(queue) == 1:
            self._program_injection_port(port, channel)

    def _program_injection_port(self, port, channel):
        pins = INJECTION_PINS[channel]
        queue = self.ports[port].injections[channel]
        index, masks = queue[0] if queue else (x1.NO_INDEX, (0,) * (len(pins) - 1))
        getattr(self.dut, f"s{port}_{pins[0]}").value = index
        for name, mask in zip(pins[1:], masks):
            getattr(self.dut, f"s{port}_{name}").value = mask

    def _injection_done_port(self, port, channel, index):
        queue = self.ports[port].injections[channel]
        if queue and queue[0][0] == index:
            queue.popleft()
            self._program_injection_port(port, channel)

    async def reset(self, cycles=6, link_up=True):
        """Reset the bridge in mid-traffic; every burst accepted before it goes unanswered."""
        self.dut.rst_n.value = 0
        self.in_reset = True
        self._drive_injection_idle()
        for side in self.ports:
            for handle in side.aw_order:
                handle.lost = True
            for handles in list(side.b_expect.values()) + list(side.r_expect.values()):
                for handle in handles:
                    handle.lost = True
                    handle.done.set()
            for handle in side.ar_order:
                handle.lost = True
                handle.done.set()
            # The channel drivers keep their queues through a reset, so empty them here.
            for channel in side.channels():
                channel.clear()
        self.checkers.reset(self.fabric.now())
        self._clear_traffic()
        self.model.reset()
        self.error_domains = set()
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst_n.value = 1
        self.in_reset = False
        self.last_progress = self.fabric.now()
        if link_up:
            await self.fabric.link_up(timeout_cycles=500)

    # REGISTERS
    async def set_dmode(self, mode, apply=True, port=0):
        await self.reg_write(bm.port_reg(port, bm.REG_PORT_DMODE), mode)
        self.model.set_dmode(port, mode)
        if apply:
            await self.apply()

    async def set_window(self, index, window, apply=True, port=0):
        base, target, cfg = window.registers()
        await self.reg_write(bm.window_reg(port, index, bm.REG_PORT_WIN_BASE), base)
        await self.reg_write(bm.window_reg(port, index, bm.REG_PORT_WIN_TARGET), target)
        await self.reg_write(bm.window_reg(port, index, bm.REG_PORT_WIN_CFG), cfg)
        self.model.set_window(port, index, window)
        if apply:
            await self.apply()

    async def set_qos(self, port, value, apply=True):
        await self.reg_write(bm.port_reg(port, bm.REG_PORT_QOS), value)
        self.model.shadow_written[port] = True
        if apply:
            await self.apply()

    async def _active_matches_shadow(self):
        for port in range(PORTS):
            shadow = self.model.shadow[port]
            if await self.reg_read(bm.port_reg(port, bm.REG_PORT_DMODE, active=True)) != shadow.dmode:
                return False
            for index, window in enumerate(shadow.windows):
                for offset, value in zip((bm.REG_PORT_WIN_BASE, bm.REG_PORT_WIN_TARGET,
                                          bm.REG_PORT_WIN_CFG), window.registers()):
                    if await self.reg_read(bm.window_reg(port, index, offset, active=True)) != value:
                        return False
        return True

    # STIMULUS
    def write(self, awid, addr, length=1, size=4, burst=bm.INCR, data=None, strobes=None,
              wdata=None, aw_addr_par=(), aw_ctl_par=(), w_par_beat=None, port=0,
              wlast_beat=None, by_register=False):
        """by_register: the parity errors named are made by an INJ_CTRL flip, not at the pins."""
        side = self.ports[port]
        if wdata is None:
            wdata = self.make_wdata(addr, length, size, burst, data, strobes)
        expect = self.model.write(port, awid, addr, length, size, burst, wdata,
                                  addr_par_bytes=aw_addr_par, ctl_par_bytes=aw_ctl_par,
                                  w_par_beat=w_par_beat, wlast_beat=wlast_beat)
        last_beat = length - 1 if wlast_beat is None else wlast_beat
        first_w = side.w_queued
        handle = x1.WriteHandle(expect, first_w, first_w + length - 1)
        handle.port = port
        x1._sample_write(expect)

        if (aw_addr_par or aw_ctl_par) and not by_register:
            self._inject_port(port, "aw", side.aw_queued, x1.parity_mask(aw_addr_par),
                              x1.parity_mask(aw_ctl_par))
        if w_par_beat is not None:
            handle.injected_w = first_w + w_par_beat
            value, strobe = wdata[w_par_beat]
            lanes = [lane for lane in range(DATA_BYTES) if (strobe >> lane) & 1] or [0]
            if not by_register:
                self._inject_port(port, "w", handle.injected_w, 1 << self.rng.choice(lanes), 0, 0)

        aw = side.aw_source._transaction_obj()
        aw.awid = awid
        aw.awaddr = addr
        aw.awlen = length - 1
        aw.awsize = size
        aw.awburst = burst
        side.aw_source.send_nowait(aw)
        for index, (value, strobe) in enumerate(wdata):
            w = side.w_source._transaction_obj()
            w.wdata = value
            w.wstrb = strobe
            w.wlast = int(index == last_beat)
            side.w_source.send_nowait(w)

        side.aw_queued += 1
        side.w_queued += length
        side.aw_order.append(handle)
        side.w_bursts.append(handle)
        if expect.answered:
            side.b_expect[awid].append(handle)
        if expect.fatal:
            self.fatal_expected = True
        self.writes.append(handle)
        return handle

    def read(self, arid, addr, length=1, size=4, burst=bm.INCR, ar_addr_par=(), ar_ctl_par=(),
             check_data=True, port=0, racy=None, by_register=False):
        side = self.ports[port]
        expect = self.model.read(port, arid, addr, length, size, burst, addr_par_bytes=ar_addr_par,
                                 ctl_par_bytes=ar_ctl_par)
        handle = x1.ReadHandle(expect, check_data, self.racy_reads if racy is None else racy)
        handle.port = port
        x1._sample_read(expect)
        if (ar_addr_par or ar_ctl_par) and not by_register:
            self._inject_port(port, "ar", side.ar_queued, x1.parity_mask(ar_addr_par),
                              x1.parity_mask(ar_ctl_par))
        ar = side.ar_source._transaction_obj()
        ar.arid = arid
        ar.araddr = addr
        ar.arlen = length - 1
        ar.arsize = size
        ar.arburst = burst
        side.ar_source.send_nowait(ar)
        side.ar_queued += 1
        side.ar_order.append(handle)
        if expect.answered:
            side.r_expect[arid].append(handle)
        if expect.fatal:
            self.fatal_expected = True
        self.reads.append(handle)
        return handle

    # MONITOR
    async def _monitor(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        while True:
            await edge
            self.cycle = self.fabric.now()
            if self.in_reset or int(dut.rst_n.value) != 1:
                continue
            handshakes = False
            for side in self.ports:
                pin = side.pin
                if self._bit(pin["awvalid"], "AWVALID") and self._bit(pin["awready"], "AWREADY"):
                    self._on_aw_port(side)
                    handshakes = True
                if self._bit(pin["wvalid"], "WVALID") and self._bit(pin["wready"], "WREADY"):
                    self._on_w_port(side)
                    handshakes = True
                if self._bit(pin["bvalid"], "BVALID") and self._bit(pin["bready"], "BREADY"):
                    self._on_b_port(side)
                    handshakes = True
                if self._bit(pin["arvalid"], "ARVALID") and self._bit(pin["arready"], "ARREADY"):
                    self._on_ar_port(side)
                    handshakes = True
                if self._bit(pin["rvalid"], "RVALID") and self._bit(pin["rready"], "RREADY"):
                    self._on_r_port(side)
                    handshakes = True
                while not side.b_sink.empty():
                    side.b_sink.recv_nowait()
                while not side.r_sink.empty():
                    side.r_sink.recv_nowait()
            if self._bit(dut.fault_event_o, "fault_event_o"):
                code = self._bit(dut.fault_code_o, "fault_code_o")
                self.fault_events.append((self.cycle, code))
                x1._sample_fault(code)
            for channel, cycles in self.flit_cycles.items():
                if self._bit(getattr(dut, x1.FLIT_VALIDS[channel]), x1.FLIT_VALIDS[channel]):
                    cycles.append(self.cycle)
            if self._bit(dut.fab_srsp_valid_o, "fab_srsp_valid_o"):
                x1._sample_snoop(bool((int(dut.fab_srsp_flit_o.value) >> 5) & 1))

            held = any(side.b_held or side.r_held for side in self.ports)
            if handshakes:
                self.last_progress = self.cycle
            elif (self.outstanding() and not held
                  and self.cycle - self.last_progress > self.hang_cycles):
                raise AssertionError(
                    f"hang: no AXI handshake for {self.hang_cycles} cycles with "
                    f"{self.outstanding()} transactions outstanding")

    def outstanding(self):
        return sum(side.outstanding() for side in self.ports)

    def _on_aw_port(self, side):
        if not side.aw_order:
            self.error(f"AW handshake on port {side.index} with nothing queued")
            return
        handle = side.aw_order.popleft()
        handle.aw_cycle = self.cycle
        expect = handle.expect
        index = side.aw_queued - len(side.aw_order) - 1
        if self._bit(side.check["aw_count"], "aw_count") != index:
            self.error(f"AW count of the harness disagrees with the monitor on port {side.index}")
        self._injection_done_port(side.index, "aw", index)
        for code in expect.faults:
            if code in (bm.FC_AW_ADDR_PAR, bm.FC_AW_CTL_PAR, bm.FC_WIN_MISS):
                self.expect_fault(code, self.cycle)
        self.allowed_faults |= set(expect.open_faults)
        if not expect.fatal:
            self.checkers.write(self.cycle, side.index, expect.awid, expect.addr,
                                expect.length - 1, expect.size, expect.burst, expect.wdata,
                                expect.dmode, addr_parity=bm.FC_AW_ADDR_PAR in expect.faults)

    def _on_w_port(self, side):
        index = side.w_seen
        side.w_seen += 1
        self._injection_done_port(side.index, "w", index)
        if not side.w_bursts:
            self.error(f"W handshake on port {side.index} with nothing queued")
            return
        if side.w_first_cycle is None:
            side.w_first_cycle = self.cycle
        side.w_last_cycle = self.cycle
        handle = side.w_bursts[0]
        if handle.injected_w == index:
            handle.bad_w_cycle = self.cycle
            self.expect_fault(bm.FC_W_PAR, self.cycle)
        if index == handle.last_w:
            handle.w_done_cycle = self.cycle
            side.w_bursts.popleft()

    def _on_b_port(self, side):
        side.b_cycles.append(self.cycle)
        b_par_bad = self._bit(side.check["b_par_bad"], "b_par_bad")
        if b_par_bad:
            side.b_par_bad_cycles.append(self.cycle)
        if self.pins_only:
            return
        where = f"port {side.index}"
        bid = self._bit(side.pin["bid"], "bid")
        bresp = self._bit(side.pin["bresp"], "bresp")
        if b_par_bad and not self.allow_pin_parity:
            self.error(f"B parity wrong on {where} (bid {bid}, bresp {bresp})")
        queue = side.b_expect.get(bid)
        if not queue:
            self.error(f"B on {where} ID {bid} with no write outstanding on that ID")
            return
        handle = queue.popleft()
        expect = handle.expect
        handle.b_cycle = self.cycle
        handle.bresp = bresp
        if handle.aw_cycle is None:
            self.error(f"B before its AW on {where}: {expect.describe()}")
        if handle.w_done_cycle is None:
            self.error(f"B before the last W beat on {where}: {expect.describe()}")
        if bresp not in expect.resp:
            self.error(f"BRESP {bm.RESP_NAMES[bresp]} on {where} for {expect.describe()}")
        x1._sample_bresp(bresp)
        if bresp == bm.SLVERR and expect.domain is not None and bm.SLVERR not in handle.model_resp:
            self.error_domains.add(expect.domain)
        if not expect.fatal:
            self.checkers.b_response(self.cycle, side.index, bid, bresp)
        handle.done.set()

    def _on_ar_port(self, side):
        if not side.ar_order:
            self.error(f"AR handshake on port {side.index} with nothing queued")
            return
        handle = side.ar_order.popleft()
        handle.ar_cycle = self.cycle
        self._injection_done_port(side.index, "ar", side.ar_queued - len(side.ar_order) - 1)
        expect = handle.expect
        for code in expect.faults:
            if code in (bm.FC_AR_ADDR_PAR, bm.FC_AR_CTL_PAR, bm.FC_WIN_MISS):
                self.expect_fault(code, self.cycle)
        self.allowed_faults |= set(expect.open_faults)
        if expect.performed:
            for line in expect.lines():
                handle.snapshot[line] = bytes(self.home.read_line(line))
                handle.first_version[line] = self._version_count(line)
        if not expect.answered:
            handle.done.set()

    def _on_r_port(self, side):
        side.r_beat_cycles.append(self.cycle)
        if self._bit(side.check["r_cpar_bad"], "r_cpar_bad") or \
                self._bit(side.check["r_dpar_bad"], "r_dpar_bad"):
            side.r_par_bad_cycles.append(self.cycle)
        if self.pins_only:
            return
        rid = self._bit(side.pin["rid"], "rid")
        rresp = self._bit(side.pin["rresp"], "rresp")
        rlast = self._bit(side.pin["rlast"], "rlast")
        queue = side.r_expect.get(rid)
        if not queue:
            self.error(f"R on port {side.index} ID {rid} with no read outstanding on that ID")
            return
        handle = queue[0]
        expect = handle.expect
        index = handle.next_beat
        handle.next_beat += 1
        what = f"beat {index} of {expect.describe()} on port {side.index}"

        if handle.ar_cycle is None:
            self.error(f"R before its AR: {what}")
        if side.r_piece is not None and side.r_piece is not handle:
            self.error(f"R beat of ID {rid} inside a piece of ID {side.r_piece.expect.arid} "
                       f"on port {side.index}")
        side.r_piece = None if index in expect.piece_ends else handle
        if rlast != int(index == expect.length - 1):
            self.error(f"RLAST {rlast} on {what}")
        if rresp not in handle.allowed_resp:
            self.error(f"RRESP {bm.RESP_NAMES[rresp]} on {what}")
        if self._bit(side.check["r_cpar_bad"], "r_cpar_bad") and not self.allow_pin_parity:
            self.error(f"R control parity wrong on {what}")
        data = self._bit(side.pin["rdata"], "rdata")
        bad_lanes = self._bit(side.check["r_dpar_bad"], "r_dpar_bad")
        if bad_lanes and not handle.bad_parity_ok and not self.allow_pin_parity:
            self.error(f"R data parity wrong on lanes {bad_lanes:#x} of {what}")
        if rresp == bm.OKAY and handle.racy and handle.check_data:
            self._check_racy_piece(handle, index, data, what)
        elif rresp == bm.OKAY or expect.zero_data:
            if handle.check_data or expect.zero_data:
                lanes = expect.expected_lanes(index, lambda line: handle.snapshot[line])
                bad = [lane for lane, byte in lanes.items() if (data >> (8 * lane)) & 0xFF != byte]
                if bad:
                    self.error(f"RDATA wrong on lanes {bad} of {what}")
        handle.rresp.append(rresp)
        handle.rdata.append(data)
        handle.r_cycles.append(self.cycle)
        x1._sample_rresp(rresp)
        if index == expect.length - 1:
            queue.popleft()
            handle.done.set()

    def _check_racy_piece(self, handle, index, data, what):
        """The rule of the one-port environment, per line piece: every beat of a piece must come
        from one content that the home held from the AR on. Each piece has its own read-once, so
        a WRAP or FIXED burst may see a line in two states."""
        piece = sum(1 for end in handle.expect.piece_ends if end < index)
        by_line = {}
        for lane, addr in handle.expect.beats[index].lane_addrs.items():
            by_line.setdefault(bm.line_of(addr), []).append((lane, addr % bm.LINE_BYTES))
        for line, lanes in by_line.items():
            versions = [handle.snapshot[line]]
            versions += self.line_versions.get(line, [])[handle.first_version[line]:]
            fits = {number for number, version in enumerate(versions)
                    if all((data >> (8 * lane)) & 0xFF == version[offset] for lane, offset in lanes)}
            key = (piece, line)
            candidates = handle.candidates.get(key)
            handle.candidates[key] = fits if candidates is None else candidates & fits
            if not handle.candidates[key]:
                self.error(f"RDATA of line {line:#x} matches no single content the home held "
                           f"since the AR, {what}")
            elif 0 not in handle.candidates[key] and index in handle.expect.piece_ends:
                self.races_seen += 1

    # COMPLETION
    async def wait_all(self, timeout_cycles=25000, ports=None):
        sides = self.ports if ports is None else [self.ports[p] for p in ports]
        start = self.fabric.now()
        while any(side.outstanding() for side in sides):
            if self.fabric.now() - start > timeout_cycles:
                pending = [f"port {side.index} {h.expect.describe()}" for side in sides
                           for q in side.b_expect.values() for h in q]
                pending += [f"port {side.index} {h.expect.describe()}" for side in sides
                            for q in side.r_expect.values() for h in q]
                raise AssertionError(f"{sum(s.outstanding() for s in sides)} transactions not "
                                     f"done after {timeout_cycles} cycles: {pending[:8]}")
            await RisingEdge(self.dut.clk)


# W BEATS HELD BACK AND W FAULT KINDS
def hold_w_beats(env, handle, keep):
    """Keep back the W beats of handle after its first keep beats until release_w_beats.

    The burst must be the last one queued on its port, and no W beat of it may have left yet.
    """
    source = env.ports[handle.port].w_source
    queued = []
    while not source.queue.empty():
        queued.append(source.queue.get_nowait())
    count = handle.last_w - handle.first_w + 1
    cut = len(queued) - count + keep
    for beat in queued[:cut]:
        source.queue.put_nowait(beat)
    handle.held = queued[cut:]


def release_w_beats(env, handle):
    source = env.ports[handle.port].w_source
    for beat in handle.held:
        source.send_nowait(beat)
    handle.held = []


def set_w_fault(env, handle, kind):
    """Move the W parity flip of handle from a data lane to the strobe or WLAST parity."""
    if kind == "data":
        return
    queue = env.ports[handle.port].injections["w"]
    position = next(number for number, (index, _) in enumerate(queue)
                    if index == handle.injected_w)
    if kind == "strobe":
        masks = (0, 1 << env.rng.randrange(DATA_BYTES // 8), 0)
    elif kind == "last":
        masks = (0, 0, 1)
    else:
        raise ValueError(f"unknown W fault kind {kind}")
    queue[position] = (handle.injected_w, masks)
    if position == 0:
        env._program_injection_port(handle.port, "w")


x1.watch_corners(X4Env)
