import logging
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, RisingEdge
from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db, coverage_section
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import AxiARSource, AxiAWSource, AxiBSink, AxiRSink, AxiWSource

from dv.env.fabric import FabricAgent
from dv.model import bridge as bm
from dv.model.checkers import WriteCheckers
from dv.model.home import HomeModel

CLK_NS = 2
DATA_BYTES = 32
ID_COUNT = 64
FAULT_REPORT_LIMIT = 16
HANG_CYCLES = 15000


# Harness pins of each channel's parity injection: index first, then the masks
INJECTION_PINS = {
    "aw": ("inj_aw_index", "inj_awaddr_par", "inj_awctl_par"),
    "w": ("inj_w_index", "inj_wdata_par", "inj_wstrb_par", "inj_wlast_par"),
    "ar": ("inj_ar_index", "inj_araddr_par", "inj_arctl_par"),
}
NO_INDEX = (1 << 32) - 1

FLIT_VALIDS = {
    "req": "fab_req_valid_o", "dato": "fab_dato_valid_o", "srsp": "fab_srsp_valid_o",
    "snp": "fab_snp_valid_i", "rsp": "fab_rsp_valid_i", "dati": "fab_dati_valid_i",
}


def _quiet_filter(record):
    return record.levelno >= logging.WARNING


def pause_generator(rng, probability):
    while True:
        yield rng.random() < probability


def parity_mask(indices):
    mask = 0
    for index in indices:
        mask |= 1 << index
    return mask


# COVER POINTS
def _alignment(expect):
    if expect.addr % bm.LINE_BYTES == 0:
        return "line"
    if expect.addr % (1 << expect.size) == 0:
        return "size"
    return "unaligned"


_write_cover = coverage_section(
    CoverPoint("top.write.burst", xf=lambda e: e.burst, bins=[bm.FIXED, bm.INCR, bm.WRAP],
               bins_labels=["FIXED", "INCR", "WRAP"]),
    CoverPoint("top.write.size", xf=lambda e: e.size, bins=list(range(6))),
    CoverPoint("top.write.alignment", xf=_alignment, bins=["line", "size", "unaligned"]),
    CoverPoint("top.write.lines", xf=lambda e: min(len(e.pieces), 3), bins=[1, 2, 3],
               bins_labels=["one", "two", "more"]),
    CoverPoint("top.write.zero_strobe_line", xf=lambda e: e.null_pieces > 0, bins=[True, False]),
    CoverPoint("top.write.partial_line", xf=lambda e: any(
        p.mask not in (0, (1 << 64) - 1) for p in e.pieces), bins=[True, False]),
    CoverPoint("top.write.dmode", xf=lambda e: e.dmode,
               bins=[bm.DMODE_PER_ID, bm.DMODE_PER_PORT, bm.DMODE_RELAXED],
               bins_labels=["per-ID", "per-port", "relaxed"]),
    CoverCross("top.write.burst_x_size", items=["top.write.burst", "top.write.size"]),
)


@_write_cover
def _sample_write(expect):
    pass


@CoverPoint("top.write.resp", xf=lambda resp: resp, bins=[bm.OKAY, bm.SLVERR, bm.DECERR],
            bins_labels=["OKAY", "SLVERR", "DECERR"])
def _sample_bresp(resp):
    pass


_read_cover = coverage_section(
    CoverPoint("top.read.burst", xf=lambda e: e.burst, bins=[bm.FIXED, bm.INCR, bm.WRAP],
               bins_labels=["FIXED", "INCR", "WRAP"]),
    CoverPoint("top.read.size", xf=lambda e: e.size, bins=list(range(6))),
    CoverPoint("top.read.alignment", xf=_alignment, bins=["line", "size", "unaligned"]),
    CoverPoint("top.read.pieces", xf=lambda e: min(len(e.piece_ends), 3), bins=[1, 2, 3],
               bins_labels=["one", "two", "more"]),
)


@_read_cover
def _sample_read(expect):
    pass


@CoverPoint("top.read.resp", xf=lambda resp: resp, bins=[bm.OKAY, bm.SLVERR, bm.DECERR],
            bins_labels=["OKAY", "SLVERR", "DECERR"])
def _sample_rresp(resp):
    pass


@CoverPoint("top.snoop.response", xf=lambda pending: pending, bins=[True, False],
            bins_labels=["PENDING", "RETURNED"])
def _sample_snoop(pending):
    pass


@CoverPoint("top.fault.code", xf=lambda code: code, bins=list(range(1, 28)))
def _sample_fault(code):
    pass


def random_burst(rng, base, span, bursts=(bm.FIXED, bm.INCR, bm.WRAP), sizes=range(6),
                 max_length=16, data_bytes=DATA_BYTES):
    """A legal burst inside [base, base + span)."""
    sizes = [size for size in sizes if (1 << size) <= data_bytes]
    while True:
        burst = rng.choice(bursts)
        size = rng.choice(list(sizes))
        number_bytes = 1 << size
        if burst == bm.WRAP:
            length = rng.choice([2, 4, 8, 16])
        else:
            length = rng.randint(1, max_length if burst == bm.INCR else min(max_length, 16))
        addr = base + rng.randrange(span)
        if burst == bm.WRAP or rng.random() < 0.5:
            addr -= addr % number_bytes
        end = addr - addr % number_bytes + number_bytes * length
        if end > base + span or not bm.burst_is_legal(addr, length, size, burst, data_bytes):
            continue
        return dict(addr=addr, length=length, size=size, burst=burst)


def random_strobes(rng, length, zero_probability=0.15, partial_probability=0.3,
                   data_bytes=DATA_BYTES):
    strobes = []
    for _ in range(length):
        draw = rng.random()
        if draw < zero_probability:
            strobes.append(0)
        elif draw < zero_probability + partial_probability:
            strobes.append(rng.getrandbits(data_bytes))
        else:
            strobes.append((1 << data_bytes) - 1)
    return strobes


# TRANSACTIONS
class WriteHandle:
    def __init__(self, expect, first_w, last_w, injected_w=None):
        self.expect = expect
        self.model_resp = set(expect.resp)
        self.first_w = first_w
        self.last_w = last_w
        self.injected_w = injected_w
        self.aw_cycle = None
        self.w_done_cycle = None
        self.bad_w_cycle = None
        self.b_cycle = None
        self.bresp = None
        self.lost = False
        self.done = Event()

    async def wait(self):
        await self.done.wait()
        return self.bresp


class ReadHandle:
    def __init__(self, expect, check_data=True, racy=False):
        self.expect = expect
        self.check_data = check_data
        self.racy = racy  # writes to the same lines may land while the read is in flight
        self.first_version = {}
        self.candidates = {}
        self.allowed_resp = set(expect.resp)
        self.bad_parity_ok = False
        self.ar_cycle = None
        self.snapshot = {}
        self.next_beat = 0
        self.rresp = []
        self.rdata = []
        self.r_cycles = []
        self.lost = False
        self.done = Event()

    async def wait(self):
        await self.done.wait()
        return self.rresp


# ENVIRONMENT
class X1Env:
    data_bytes = DATA_BYTES

    def __init__(self, dut, seed=1, round_trip=60, credit_loop=60, backpressure=0.3, gaps=0.2,
                 home_options=None, checker_options=None, fabric_options=None):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.log = dut._log
        self.backpressure = backpressure
        self.gaps = gaps

        self.model = bm.BridgeModel(ports=1, data_bytes=DATA_BYTES)
        self.home = HomeModel(seed=seed, round_trip=round_trip, credit_loop=credit_loop,
                              **(home_options or {}))
        self.fabric = FabricAgent(dut, dut.clk, dut.rst_n, self.home, period_ns=CLK_NS, seed=seed,
                                  **(fabric_options or {}))
        self.checkers = WriteCheckers(self.home, data_bytes=DATA_BYTES, ports=1,
                                      translate=self.model.translate, **(checker_options or {}))
        self.cpus = []
        self.line_versions = {}  # line -> every content the home has held since the test began
        self.home.on_write.append(self._on_home_write)

        bus = AxiBus.from_prefix(dut, "s_axi")
        reset = dict(reset=dut.rst_n, reset_active_level=False)
        self.aw_source = AxiAWSource(bus.write.aw, dut.clk, **reset)
        self.w_source = AxiWSource(bus.write.w, dut.clk, **reset)
        self.b_sink = AxiBSink(bus.write.b, dut.clk, **reset)
        self.ar_source = AxiARSource(bus.read.ar, dut.clk, **reset)
        self.r_sink = AxiRSink(bus.read.r, dut.clk, **reset)
        logging.getLogger("cocotb.apb_host.s_apb").addFilter(_quiet_filter)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk)
        self.apb.return_int = True
        for channel in (self.aw_source, self.w_source, self.b_sink, self.ar_source, self.r_sink):
            channel.log.setLevel("WARNING")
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
        self.shared_lines = set()  # lines that CPU models also write, left out of check_memory
        self.allow_pin_parity = False
        self.pins_only = False  # B and R handshakes are only counted, not checked
        self.b_cycles = []
        self.r_beat_cycles = []
        self.flit_cycles = {}  # channel -> cycles with its valid high, for watched channels
        self.cycle = 0
        self.last_progress = 0
        self.hang_cycles = HANG_CYCLES
        self.monitor_task = None
        self.clock_task = None
        self.in_reset = True
        self._clear_traffic()

    def _clear_traffic(self):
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
        self.writes = []
        self.reads = []
        self.w_first_cycle = None
        self.w_last_cycle = None

    def error(self, text):
        self.log.error("%d: %s", self.cycle, text)
        self.errors.append(f"cycle {self.cycle}: {text}")

    # BRING-UP AND RESET
    async def start(self, reset_cycles=8, link=True):
        dut = self.dut
        self.clock_task = Clock(dut.clk, CLK_NS, unit="ns").start()
        dut.rst_n.value = 0
        dut.clear_flags.value = 1
        self._drive_injection_idle()
        dut.s_axi_awlock.value = 0
        dut.s_axi_awcache.value = 0
        dut.s_axi_awprot.value = 0
        dut.s_axi_awqos.value = 0
        dut.s_axi_arlock.value = 0
        dut.s_axi_arcache.value = 0
        dut.s_axi_arprot.value = 0
        dut.s_axi_arqos.value = 0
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
        for source in (self.aw_source, self.w_source, self.ar_source):
            if self.gaps:
                source.set_pause_generator(pause_generator(rng, self.gaps))
            else:
                source.clear_pause_generator()
        for sink in (self.b_sink, self.r_sink):
            if self.backpressure:
                sink.set_pause_generator(pause_generator(rng, self.backpressure))
            else:
                sink.clear_pause_generator()

    def set_traffic_shape(self, backpressure=None, gaps=None):
        if backpressure is not None:
            self.backpressure = backpressure
        if gaps is not None:
            self.gaps = gaps
        self._set_pauses()

    def _drive_injection_idle(self):
        for pins in INJECTION_PINS.values():
            getattr(self.dut, pins[0]).value = NO_INDEX
            for name in pins[1:]:
                getattr(self.dut, name).value = 0

    def _inject(self, channel, index, *masks):
        """Queue a parity flip for the transfer of channel with handshake count index."""
        queue = self.injections[channel]
        queue.append((index, masks))
        if len(queue) == 1:
            self._program_injection(channel)

    def _program_injection(self, channel):
        pins = INJECTION_PINS[channel]
        queue = self.injections[channel]
        index, masks = queue[0] if queue else (NO_INDEX, (0,) * (len(pins) - 1))
        getattr(self.dut, pins[0]).value = index
        for name, mask in zip(pins[1:], masks):
            getattr(self.dut, name).value = mask

    def _injection_done(self, channel, index):
        queue = self.injections[channel]
        if queue and queue[0][0] == index:
            queue.popleft()
            self._program_injection(channel)

    async def reset(self, cycles=6, link_up=True):
        """Reset the bridge in mid-traffic; every burst accepted before it goes unanswered."""
        self.dut.rst_n.value = 0
        self.in_reset = True
        self._drive_injection_idle()
        for handle in self.aw_order:
            handle.lost = True
        for handles in list(self.b_expect.values()) + list(self.r_expect.values()):
            for handle in handles:
                handle.lost = True
                handle.done.set()
        for handle in self.ar_order:
            handle.lost = True
            handle.done.set()
        # The channel drivers keep their queues through a reset, so empty them here.
        for channel in (self.aw_source, self.w_source, self.b_sink, self.ar_source, self.r_sink):
            channel.clear()
        self._clear_traffic()
        self.model.reset()
        self.error_domains = set()

        # A write-line sent before the reset may still be applied until the home sees the link
        # drop, so the checkers forget open bursts only then.
        await ClockCycles(self.dut.clk, cycles)
        for _ in range(20):
            if not self.fabric.link.up:
                break
            await RisingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)
        self.checkers.reset(self.fabric.now())
        self.dut.rst_n.value = 1
        self.in_reset = False
        self.last_progress = self.fabric.now()
        if link_up:
            await self.fabric.link_up(timeout_cycles=500)

    # REGISTERS
    async def reg_write(self, addr, value, error=False):
        await self.apb.write(addr, value & 0xFFFFFFFF, error_expected=error)

    async def reg_read(self, addr, error=False):
        return int(await self.apb.read(addr, error_expected=error))

    async def set_dmode(self, mode, apply=True):
        await self.reg_write(bm.port_reg(0, bm.REG_PORT_DMODE), mode)
        self.model.set_dmode(0, mode)
        if apply:
            await self.apply()

    async def set_window(self, index, window, apply=True):
        base, target, cfg = window.registers()
        await self.reg_write(bm.window_reg(0, index, bm.REG_PORT_WIN_BASE), base)
        await self.reg_write(bm.window_reg(0, index, bm.REG_PORT_WIN_TARGET), target)
        await self.reg_write(bm.window_reg(0, index, bm.REG_PORT_WIN_CFG), cfg)
        self.model.set_window(0, index, window)
        if apply:
            await self.apply()

    async def apply(self, timeout_cycles=2000):
        """Request a transfer and wait until STATE shows it done and the active copy matches."""
        start = self.fabric.now()
        await self.reg_write(bm.REG_CMD, bm.CMD_APPLY)
        statuses = []
        while True:
            state = await self.reg_read(bm.REG_STATE)
            status = (state >> 4) & 7
            statuses.append(status)
            if status in (bm.APPLY_REJECTED, bm.APPLY_ABORTED):
                self.error(f"apply ended with status {status}")
                return status
            if status == bm.APPLY_DONE and await self._active_matches_shadow():
                break
            if self.fabric.now() - start > timeout_cycles:
                self.error(f"apply not done after {timeout_cycles} cycles, apply status "
                           f"{statuses[:6]} ... {statuses[-1]}")
                return status
        if statuses[0] == bm.APPLY_DONE and len(statuses) > 1:
            self.notes.append(f"STATE showed the previous apply DONE {statuses.index(bm.APPLY_BUSY) if bm.APPLY_BUSY in statuses else '?'} reads after CMD.apply")
        self.model.apply()
        return bm.APPLY_DONE

    async def _active_matches_shadow(self):
        shadow = self.model.shadow[0]
        if await self.reg_read(bm.port_reg(0, bm.REG_PORT_DMODE, active=True)) != shadow.dmode:
            return False
        for index, window in enumerate(shadow.windows):
            for offset, value in zip((bm.REG_PORT_WIN_BASE, bm.REG_PORT_WIN_TARGET, bm.REG_PORT_WIN_CFG),
                                     window.registers()):
                if await self.reg_read(bm.window_reg(0, index, offset, active=True)) != value:
                    return False
        return True

    async def wait_state(self, state, timeout_cycles=4000):
        start = self.fabric.now()
        while True:
            value = await self.reg_read(bm.REG_STATE)
            if value & 3 == state:
                if state == bm.STATE_SAFE:
                    self.model.enter_safe()
                return value
            if self.fabric.now() - start > timeout_cycles:
                self.error(f"STATE {value:#x} did not reach state {state} in {timeout_cycles} cycles")
                return value

    async def flush(self, timeout_cycles=4000):
        """CMD.flush: every burst not yet answered may now end OKAY or SLVERR."""
        start = self.fabric.now()
        await self.reg_write(bm.REG_CMD, bm.CMD_FLUSH)
        self.model.enter_flush()
        self.relax_outstanding()
        await self.wait_state(bm.STATE_SAFE, timeout_cycles)
        return self.fabric.now() - start

    def relax_outstanding(self):
        for handle in self.writes:
            if handle.bresp is None and handle.expect.answered and not handle.lost:
                handle.expect.resp |= {bm.OKAY, bm.SLVERR}
                handle.expect.note += " (flush)"
        for handle in self.reads:
            if len(handle.rresp) < handle.expect.length and handle.expect.answered:
                handle.allowed_resp |= {bm.OKAY, bm.SLVERR}
                handle.expect.note += " (flush)"

    async def check_failed_domains(self, clear=True):
        """DOM_FAILED holds every domain the model failed, and others only after an unpredicted error."""
        must = set(self.model.failed)
        may = must | self.error_domains
        seen = set()
        for offset, base in ((bm.REG_DOM_FAILED_LO, 0), (bm.REG_DOM_FAILED_HI, 32)):
            value = await self.reg_read(offset)
            seen |= {base + bit for bit in range(32) if (value >> bit) & 1}
        if not must <= seen <= may:
            self.error(f"DOM_FAILED holds domains {sorted(seen)}, expected {sorted(must)}"
                       f"{f' and possibly {sorted(may - must)}' if may != must else ''}")
        if clear and seen | may:
            await self.clear_failed_domains(sorted(seen | may))

    async def clear_fault_status(self):
        """Check FAULT_STATUS against the faults expected since the last clear, then clear it."""
        await self._check_fault_status()
        await self.reg_write(bm.REG_FAULT_STATUS, 0xFFFFFFFF)
        self.status_base = len(self.expected_faults)

    async def resume(self):
        await self.clear_fault_status()
        await self.reg_write(bm.REG_CMD, bm.CMD_RESUME)
        await self.wait_state(bm.STATE_RUN, timeout_cycles=200)
        self.model.resume()
        self.fatal_expected = False

    async def clear_failed_domains(self, domains):
        low = parity_mask(d for d in domains if d < 32)
        high = parity_mask(d - 32 for d in domains if d >= 32)
        if low:
            await self.reg_write(bm.REG_DOM_FAILED_LO, low)
        if high:
            await self.reg_write(bm.REG_DOM_FAILED_HI, high)
        self.model.clear_failed(domains)
        self.error_domains -= set(domains)

    # STIMULUS
    def random_bytes(self, count):
        return bytes(self.rng.getrandbits(8) for _ in range(count))

    def make_wdata(self, addr, length, size, burst, data=None, strobes=None):
        """Beats for a burst: data is the byte stream in beat order, strobes masks each beat."""
        beats = bm.burst_beats(addr, length, size, burst, self.data_bytes)
        wdata = []
        stream = iter(data) if data is not None else None
        for beat in beats:
            value = 0
            strobe = 0
            for lane in beat.lanes():
                byte = next(stream) if stream is not None else self.rng.getrandbits(8)
                value |= byte << (8 * lane)
                strobe |= 1 << lane
            if strobes is not None:
                strobe &= strobes[beat.index]
            # Lanes outside the beat carry noise, which the bridge must ignore.
            for lane in range(self.data_bytes):
                if not beat.low <= lane <= beat.high:
                    value |= self.rng.getrandbits(8) << (8 * lane)
            wdata.append((value, strobe))
        return wdata

    def write(self, awid, addr, length=1, size=5, burst=bm.INCR, data=None, strobes=None,
              wdata=None, aw_addr_par=(), aw_ctl_par=(), w_par_beat=None, w_par="data",
              w_hold_after=None, lock=0, cache=0, prot=0, qos=0):
        if wdata is None:
            wdata = self.make_wdata(addr, length, size, burst, data, strobes)
        expect = self.model.write(0, awid, addr, length, size, burst, wdata,
                                  addr_par_bytes=aw_addr_par, ctl_par_bytes=aw_ctl_par,
                                  w_par_beat=w_par_beat)
        first_w = self.w_queued
        handle = WriteHandle(expect, first_w, first_w + length - 1)
        _sample_write(expect)

        if aw_addr_par or aw_ctl_par:
            self._inject("aw", self.aw_queued, parity_mask(aw_addr_par), parity_mask(aw_ctl_par))
        if w_par_beat is not None:
            handle.injected_w = first_w + w_par_beat
            value, strobe = wdata[w_par_beat]
            lanes = [lane for lane in range(DATA_BYTES) if (strobe >> lane) & 1] or [0]
            # The register kind leaves the pins alone: the bridge's own injection flips the beat.
            if w_par != "register":
                self._inject("w", handle.injected_w,
                             (1 << self.rng.choice(lanes)) if w_par == "data" else 0,
                             (1 << self.rng.randrange(4)) if w_par == "strobe" else 0,
                             1 if w_par == "last" else 0)

        aw = self.aw_source._transaction_obj()
        aw.awid = awid
        aw.awaddr = addr
        aw.awlen = length - 1
        aw.awsize = size
        aw.awburst = burst
        aw.awlock = lock
        aw.awcache = cache
        aw.awprot = prot
        aw.awqos = qos
        self.aw_source.send_nowait(aw)
        handle.held = []
        for index, (value, strobe) in enumerate(wdata):
            w = self.w_source._transaction_obj()
            w.wdata = value
            w.wstrb = strobe
            w.wlast = int(index == length - 1)
            if w_hold_after is not None and index >= w_hold_after:
                handle.held.append(w)
            else:
                self.w_source.send_nowait(w)

        self.aw_queued += 1
        self.w_queued += length
        self.aw_order.append(handle)
        self.w_bursts.append(handle)
        if expect.answered:
            self.b_expect[awid].append(handle)
        if expect.fatal:
            self.fatal_expected = True
        self.writes.append(handle)
        return handle

    def read(self, arid, addr, length=1, size=5, burst=bm.INCR, ar_addr_par=(), ar_ctl_par=(),
             check_data=True, lock=0, cache=0, prot=0, qos=0, racy=False):
        expect = self.model.read(0, arid, addr, length, size, burst, addr_par_bytes=ar_addr_par,
                                 ctl_par_bytes=ar_ctl_par)
        handle = ReadHandle(expect, check_data, racy)
        _sample_read(expect)
        if ar_addr_par or ar_ctl_par:
            self._inject("ar", self.ar_queued, parity_mask(ar_addr_par), parity_mask(ar_ctl_par))
        ar = self.ar_source._transaction_obj()
        ar.arid = arid
        ar.araddr = addr
        ar.arlen = length - 1
        ar.arsize = size
        ar.arburst = burst
        ar.arlock = lock
        ar.arcache = cache
        ar.arprot = prot
        ar.arqos = qos
        self.ar_source.send_nowait(ar)
        self.ar_queued += 1
        self.ar_order.append(handle)
        if expect.answered:
            self.r_expect[arid].append(handle)
        if expect.fatal:
            self.fatal_expected = True
        self.reads.append(handle)
        return handle

    def release_w(self, handle):
        """Send the W beats that write() held back; no other burst's W may be queued meanwhile."""
        for w in handle.held:
            self.w_source.send_nowait(w)
        handle.held = []

    def add_cpu(self, agent):
        from dv.model.cpu import CpuModel

        cpu = CpuModel(self.home, agent=agent)
        self.fabric.add_cpu(cpu)
        self.cpus.append(cpu)
        return cpu

    def expect_fault(self, code, trigger=None):
        self.expected_faults.append((code, trigger))

    # MONITOR
    def _on_home_write(self, record):
        if record.status == "applied":
            self.line_versions.setdefault(record.line, []).append(bytes(self.home.read_line(record.line)))

    def _version_count(self, line):
        return len(self.line_versions.get(line, ()))

    def _bit(self, handle, name):
        try:
            return int(handle.value)
        except ValueError:
            self.error(f"{name} is unknown")
            return 0

    async def _monitor(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        pins = {name: getattr(dut, name) for name in (
            "rst_n", "s_axi_awvalid", "s_axi_awready", "s_axi_wvalid", "s_axi_wready",
            "s_axi_bvalid", "s_axi_bready", "s_axi_arvalid", "s_axi_arready", "s_axi_rvalid",
            "s_axi_rready", "fault_event_o", "fab_srsp_valid_o")}
        while True:
            await edge
            self.cycle = self.fabric.now()
            if self.in_reset or int(pins["rst_n"].value) != 1:
                continue
            handshakes = False
            if self._bit(pins["s_axi_awvalid"], "AWVALID") and self._bit(pins["s_axi_awready"], "AWREADY"):
                self._on_aw()
                handshakes = True
            if self._bit(pins["s_axi_wvalid"], "WVALID") and self._bit(pins["s_axi_wready"], "WREADY"):
                self._on_w()
                handshakes = True
            if self._bit(pins["s_axi_bvalid"], "BVALID") and self._bit(pins["s_axi_bready"], "BREADY"):
                self._on_b()
                handshakes = True
            if self._bit(pins["s_axi_arvalid"], "ARVALID") and self._bit(pins["s_axi_arready"], "ARREADY"):
                self._on_ar()
                handshakes = True
            if self._bit(pins["s_axi_rvalid"], "RVALID") and self._bit(pins["s_axi_rready"], "RREADY"):
                self._on_r()
                handshakes = True
            if self._bit(pins["fault_event_o"], "fault_event_o"):
                code = self._bit(dut.fault_code_o, "fault_code_o")
                self.fault_events.append((self.cycle, code))
                _sample_fault(code)
            for channel, cycles in self.flit_cycles.items():
                if self._bit(getattr(dut, FLIT_VALIDS[channel]), FLIT_VALIDS[channel]):
                    cycles.append(self.cycle)
            if self._bit(pins["fab_srsp_valid_o"], "fab_srsp_valid_o"):
                _sample_snoop(bool((int(dut.fab_srsp_flit_o.value) >> 5) & 1))
            while not self.b_sink.empty():
                self.b_sink.recv_nowait()
            while not self.r_sink.empty():
                self.r_sink.recv_nowait()

            if handshakes:
                self.last_progress = self.cycle
            elif self.outstanding() and self.cycle - self.last_progress > self.hang_cycles:
                raise AssertionError(
                    f"hang: no AXI handshake for {self.hang_cycles} cycles with "
                    f"{self.outstanding()} transactions outstanding")

    def outstanding(self):
        waiting_b = sum(len(q) for q in self.b_expect.values())
        waiting_r = sum(len(q) for q in self.r_expect.values())
        return len(self.aw_order) + len(self.w_bursts) + waiting_b + len(self.ar_order) + waiting_r

    def _on_aw(self):
        if not self.aw_order:
            self.error("AW handshake with nothing queued")
            return
        handle = self.aw_order.popleft()
        handle.aw_cycle = self.cycle
        expect = handle.expect
        index = self.aw_queued - len(self.aw_order) - 1
        if self._bit(self.dut.aw_count, "aw_count") != index:
            self.error("AW count of the harness disagrees with the monitor")
        self._injection_done("aw", index)
        for code in expect.faults:
            if code in (bm.FC_AW_ADDR_PAR, bm.FC_AW_CTL_PAR, bm.FC_WIN_MISS):
                self.expect_fault(code, self.cycle)
        if not expect.fatal:
            self.checkers.write(self.cycle, 0, expect.awid, expect.addr, expect.length - 1,
                                expect.size, expect.burst, expect.wdata, expect.dmode,
                                addr_parity=bm.FC_AW_ADDR_PAR in expect.faults)

    def _on_w(self):
        index = self.w_seen
        self.w_seen += 1
        self._injection_done("w", index)
        if not self.w_bursts:
            self.error("W handshake with nothing queued")
            return
        if self.w_first_cycle is None:
            self.w_first_cycle = self.cycle
        self.w_last_cycle = self.cycle
        handle = self.w_bursts[0]
        if handle.injected_w == index:
            handle.bad_w_cycle = self.cycle
            self.expect_fault(bm.FC_W_PAR, self.cycle)
        if index == handle.last_w:
            handle.w_done_cycle = self.cycle
            self.w_bursts.popleft()

    def _on_b(self):
        dut = self.dut
        self.b_cycles.append(self.cycle)
        if self.pins_only:
            return
        bid = self._bit(dut.s_axi_bid, "s_axi_bid")
        bresp = self._bit(dut.s_axi_bresp, "s_axi_bresp")
        if self._bit(dut.b_par_bad, "b_par_bad") and not self.allow_pin_parity:
            self.error(f"B parity wrong (bid {bid}, bresp {bresp})")
        queue = self.b_expect.get(bid)
        if not queue:
            self.error(f"B on ID {bid} with no write outstanding on that ID")
            return
        handle = queue.popleft()
        expect = handle.expect
        handle.b_cycle = self.cycle
        handle.bresp = bresp
        if handle.aw_cycle is None:
            self.error(f"B before its AW: {expect.describe()}")
        if handle.w_done_cycle is None:
            self.error(f"B before the last W beat: {expect.describe()}")
        if bresp not in expect.resp:
            self.error(f"BRESP {bm.RESP_NAMES[bresp]} for {expect.describe()}")
        _sample_bresp(bresp)
        # An error the model did not predict (flush, fabric error status) may have failed the domain.
        if bresp == bm.SLVERR and expect.domain is not None and bm.SLVERR not in handle.model_resp:
            self.error_domains.add(expect.domain)
        if not expect.fatal:
            self.checkers.b_response(self.cycle, 0, bid, bresp)
        handle.done.set()

    def _on_ar(self):
        if not self.ar_order:
            self.error("AR handshake with nothing queued")
            return
        handle = self.ar_order.popleft()
        handle.ar_cycle = self.cycle
        self._injection_done("ar", self.ar_queued - len(self.ar_order) - 1)
        expect = handle.expect
        for code in expect.faults:
            if code in (bm.FC_AR_ADDR_PAR, bm.FC_AR_CTL_PAR, bm.FC_WIN_MISS):
                self.expect_fault(code, self.cycle)
        if expect.performed:
            for line in expect.lines():
                handle.snapshot[line] = bytes(self.home.read_line(line))
                handle.first_version[line] = self._version_count(line)
        if not expect.answered:
            handle.done.set()

    def _on_r(self):
        dut = self.dut
        self.r_beat_cycles.append(self.cycle)
        if self.pins_only:
            return
        rid = self._bit(dut.s_axi_rid, "s_axi_rid")
        rresp = self._bit(dut.s_axi_rresp, "s_axi_rresp")
        rlast = self._bit(dut.s_axi_rlast, "s_axi_rlast")
        queue = self.r_expect.get(rid)
        if not queue:
            self.error(f"R on ID {rid} with no read outstanding on that ID")
            return
        handle = queue[0]
        expect = handle.expect
        index = handle.next_beat
        handle.next_beat += 1
        what = f"beat {index} of {expect.describe()}"

        if handle.ar_cycle is None:
            self.error(f"R before its AR: {what}")
        if self.r_piece is not None and self.r_piece is not handle:
            self.error(f"R beat of ID {rid} inside a piece of ID {self.r_piece.expect.arid}")
        self.r_piece = None if index in expect.piece_ends else handle
        if rlast != int(index == expect.length - 1):
            self.error(f"RLAST {rlast} on {what}")
        if rresp not in handle.allowed_resp:
            self.error(f"RRESP {bm.RESP_NAMES[rresp]} on {what}")
        if self._bit(dut.r_cpar_bad, "r_cpar_bad") and not self.allow_pin_parity:
            self.error(f"R control parity wrong on {what}")
        data = self._bit(dut.s_axi_rdata, "s_axi_rdata")
        bad_lanes = self._bit(dut.r_dpar_bad, "r_dpar_bad")
        if bad_lanes and not handle.bad_parity_ok and not self.allow_pin_parity:
            self.error(f"R data parity wrong on lanes {bad_lanes:#x} of {what}")
        if rresp == bm.OKAY and handle.racy:
            self._check_racy_beat(handle, index, data, what)
        elif rresp == bm.OKAY or expect.zero_data:
            if handle.check_data or expect.zero_data:
                lanes = expect.expected_lanes(index, lambda line: handle.snapshot[line])
                bad = [lane for lane, byte in lanes.items() if (data >> (8 * lane)) & 0xFF != byte]
                if bad:
                    self.error(f"RDATA wrong on lanes {bad} of {what}")
        handle.rresp.append(rresp)
        handle.rdata.append(data)
        handle.r_cycles.append(self.cycle)
        _sample_rresp(rresp)
        if index == expect.length - 1:
            queue.popleft()
            handle.done.set()

    def check_memory(self):
        """Compare the home copy with the model's lines of every write, in AW order.

        A line written by two domains, or twice in relaxed mode, has no defined final value and
        is left out.
        """
        image = {}
        for handle in self.writes:
            expect = handle.expect
            if handle.lost or handle.bresp is None or expect.fatal:
                continue
            if handle.bresp != bm.OKAY and not expect.note.startswith("W parity"):
                continue
            key = expect.domain if expect.domain is not None else id(handle)
            for line in expect.lines:
                entry = image.setdefault(line.line, {"data": bytearray(64), "mask": 0, "key": key})
                if entry["key"] != key:
                    entry["key"] = None
                for offset in range(bm.LINE_BYTES):
                    if (line.mask >> offset) & 1:
                        entry["data"][offset] = line.data[offset]
                entry["mask"] |= line.mask
        checked = 0
        for address, entry in sorted(image.items()):
            if entry["key"] is None or address in self.shared_lines:
                continue
            home = self.home.read_line(address)
            bad = [offset for offset in range(bm.LINE_BYTES)
                   if (entry["mask"] >> offset) & 1 and home[offset] != entry["data"][offset]]
            if bad:
                self.error(f"home line {address:#012x} differs from the model at bytes {bad[:16]}")
            checked += 1
        return checked

    def _check_racy_beat(self, handle, index, data, what):
        """Every beat of a line must come from one content the home held from the AR on.

        Only for bursts that read each line once; a WRAP or FIXED burst may read a line twice.
        """
        by_line = {}
        for lane, addr in handle.expect.beats[index].lane_addrs.items():
            by_line.setdefault(bm.line_of(addr), []).append((lane, addr % bm.LINE_BYTES))
        for line, lanes in by_line.items():
            versions = [handle.snapshot[line]]
            versions += self.line_versions.get(line, [])[handle.first_version[line]:]
            fits = {number for number, version in enumerate(versions)
                    if all((data >> (8 * lane)) & 0xFF == version[offset] for lane, offset in lanes)}
            candidates = handle.candidates.get(line)
            handle.candidates[line] = fits if candidates is None else candidates & fits
            if not handle.candidates[line]:
                self.error(f"RDATA of line {line:#x} matches no single content the home held "
                           f"since the AR, {what}")

    # COMPLETION AND CHECKS
    async def wait_all(self, timeout_cycles=25000):
        start = self.fabric.now()
        while self.outstanding():
            if self.fabric.now() - start > timeout_cycles:
                pending = [h.expect.describe() for q in self.b_expect.values() for h in q]
                pending += [h.expect.describe() for q in self.r_expect.values() for h in q]
                raise AssertionError(f"{self.outstanding()} transactions not done after "
                                     f"{timeout_cycles} cycles: {pending[:8]}")
            await RisingEdge(self.dut.clk)

    async def finish(self, idle_timeout=20000, check_status=True):
        await self.wait_all()
        if not self.fatal_expected:
            await self.fabric.wait_idle(timeout_cycles=idle_timeout)
            self.checkers.check_idle(self.fabric.now())
        await ClockCycles(self.dut.clk, FAULT_REPORT_LIMIT + 4)
        self._check_faults()
        if check_status:
            await self._check_fault_status()
            await self.check_failed_domains(clear=False)
        proto = self._bit(self.dut.proto_bad, "proto_bad") & ~self.proto_allowed
        if proto:
            self.error(f"harness rule flags {proto:#06b} (bit 0 B held, 1 R held, 2 busy in reset, "
                       f"3 unknown handshake)")
        problems = list(self.errors)
        try:
            self.checkers.final()
        except AssertionError as failure:
            problems.append(str(failure))
        problems += self.fabric.errors()
        for note in self.notes:
            self.log.warning("note: %s", note)
        self.export_coverage()
        answered = [h for h in self.writes if h.bresp is not None]
        self.log.info(
            "%d writes (%d B: %d OKAY), %d reads (%d R beats), %d write-lines at the home, "
            "%d fault events, %d problems", len(self.writes), len(answered),
            sum(1 for h in answered if h.bresp == bm.OKAY), len(self.reads),
            sum(len(h.rresp) for h in self.reads), len(self.home.log), len(self.fault_events),
            len(problems))
        if problems:
            raise AssertionError(f"{len(problems)} problems:\n  " + "\n  ".join(problems[:40]))

    def _check_faults(self):
        events = list(self.fault_events)
        expected_codes = {code for code, _ in self.expected_faults}
        for code, trigger in self.expected_faults:
            match = None
            for event in events:
                cycle, seen = event
                if seen == code and (trigger is None or trigger <= cycle <= trigger + FAULT_REPORT_LIMIT):
                    match = event
                    break
            # Faults of one code in one cycle give one event, so an event may serve several.
            # Another fault in the window may have hidden this one, because only one code is
            # shown per cycle; FAULT_STATUS still has to hold it.
            if match is None and trigger is not None:
                masked = [event for event in events
                          if trigger <= event[0] <= trigger + FAULT_REPORT_LIMIT and event[1] != code]
                if masked:
                    self.notes.append(f"fault {code} of cycle {trigger} may be hidden by {masked[0]}")
                    continue
            if match is None:
                window = "" if trigger is None else f" within {FAULT_REPORT_LIMIT} cycles of {trigger}"
                self.error(f"fault {code} not reported{window}")
        for cycle, code in events:
            if code not in expected_codes and code not in self.allowed_faults:
                self.error(f"unexpected fault {code} at cycle {cycle}")
        fatal = self._bit(self.dut.fault_fatal_o, "fault_fatal_o")
        fatal_required = bool(self._codes_since_clear() & bm.FATAL_DEFAULT)
        fatal_allowed = fatal_required or bool(self.allowed_faults & bm.FATAL_DEFAULT)
        if (fatal and not fatal_allowed) or (not fatal and fatal_required):
            self.error(f"fault_fatal_o is {fatal}")

    def _codes_since_clear(self):
        return {code for code, _ in self.expected_faults[self.status_base:]}

    async def _check_fault_status(self):
        status = await self.reg_read(bm.REG_FAULT_STATUS)
        expected = parity_mask(self._codes_since_clear())
        extra = status & ~expected & ~parity_mask(self.allowed_faults)
        missing = expected & ~status
        if extra or missing:
            self.error(f"FAULT_STATUS {status:#010x}, expected {expected:#010x}")

    def export_coverage(self):
        folder = os.environ.get("CKB_TB_OUT")
        if folder:
            coverage_db.export_to_yaml(filename=os.path.join(folder, "coverage.yml"))


# PARITY SWEEPS
class Handshakes:
    """Cycles of the AW, W and AR handshakes on the pins."""

    def __init__(self, env):
        self.env = env
        self.cycles = {"aw": [], "w": [], "ar": []}

    async def run(self):
        dut = self.env.dut
        pairs = {"aw": (dut.s_axi_awvalid, dut.s_axi_awready), "w": (dut.s_axi_wvalid, dut.s_axi_wready),
                 "ar": (dut.s_axi_arvalid, dut.s_axi_arready)}
        while True:
            await RisingEdge(dut.clk)
            if str(dut.rst_n.value) != "1":
                continue
            now = self.env.fabric.now()
            for name, (valid, ready) in pairs.items():
                if str(valid.value) == "1" and str(ready.value) == "1":
                    self.cycles[name].append(now)


def probe_snoop(home, addr, agent=0):
    """A snoop-invalidate from the home for a line the bridge does not hold, answered PENDING."""
    from dv.model.flit import OP_SNP_INV, Msg, line_of

    port = home.ports[agent]
    tag = port.free_tags.popleft()
    port.snoops[tag] = line_of(addr)
    home.line_state(addr)
    port.outbox["snp"].append((home.now, Msg(OP_SNP_INV, txn=tag, addr=line_of(addr))))


async def wait_fault_event(env, code, since, cycles, first=0):
    """Cycle of the first fault event with code at or after since, or None; events before first are skipped."""
    for _ in range(cycles):
        for cycle, seen in env.fault_events[first:]:
            if cycle >= since and seen == code:
                return cycle
        first = max(first, len(env.fault_events) - 8)
        await RisingEdge(env.dut.clk)
    return None


def forget_refused_write_lines(env):
    """Write-lines the home refused for bad data parity carry flipped bytes that match no AXI write."""
    env.checkers.unmatched = [entry for entry in env.checkers.unmatched if entry[0].status != "poisoned"]


class SweepTraffic:
    """One transaction per injected flip, each on its own line; its outcome is left open."""

    def __init__(self, env):
        self.env = env
        self.number = 0

    def next_line(self):
        self.number += 1
        return 0x80_0000 + 0x40 * self.number

    def write(self):
        handle = self.env.write(awid=self.number % ID_COUNT, addr=self.next_line(), length=2)
        handle.expect.resp = {bm.OKAY, bm.SLVERR}
        handle.expect.lines = []
        return handle

    def read(self):
        handle = self.env.read(arid=self.number % ID_COUNT, addr=self.next_line(), length=2, check_data=False)
        handle.allowed_resp = {bm.OKAY, bm.SLVERR}
        handle.bad_parity_ok = True
        return handle

    def snoop(self):
        probe_snoop(self.env.home, self.next_line())

    def start(self, kind):
        return {"write": self.write, "read": self.read, "snoop": self.snoop}[kind]()


def sweep_env(dut, seed):
    """A bridge with a short home round trip, every fault code allowed and the write checkers relaxed
    only in what a flipped flit can change (stale write-lines, gaps in sequence numbers)."""
    env = X1Env(dut, seed=seed, round_trip=4, credit_loop=8, backpressure=0, gaps=0,
                home_options=dict(req_credits=64))
    env.allowed_faults = set(range(1, 28))
    env.flit_cycles = {channel: [] for channel in FLIT_VALIDS}
    env.checkers.allow_stale = True
    env.checkers.strict_seq = False
    return env


async def fresh_bridge(env, relaxed=False):
    """Reset after a fatal flip; the fault log starts again."""
    await env.reset(cycles=3)
    env.status_base = len(env.expected_faults)
    env.fatal_expected = False
    if relaxed:
        await env.set_dmode(bm.DMODE_RELAXED)

# CORNER CASES
# Every environment also watches for the corner cases of the requirements. The watcher is
# attached after construction so that the environment classes stay as they are.
from dv.env.corners import CornerCover  # noqa: E402


def watch_corners(env_class):
    build = env_class.__init__

    def init(self, *args, **kwargs):
        build(self, *args, **kwargs)
        self.corners = CornerCover(self)

    env_class.__init__ = init
    return env_class


watch_corners(X1Env)
