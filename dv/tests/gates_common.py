from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

RESET_CYCLES = 8
CHECK_CYCLES = 64

# AXI pins of one port, as the harness names them after its prefix
AXI_INPUTS = (
    "awvalid", "awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache", "awprot",
    "awqos", "wvalid", "wdata", "wstrb", "wlast", "bready", "arvalid", "arid", "araddr", "arlen",
    "arsize", "arburst", "arlock", "arcache", "arprot", "arqos", "rready",
)
AXI_CONTROL_OUTPUTS = ("awready", "wready", "arready", "bvalid", "rvalid")
AXI_OTHER_OUTPUTS = ("bid", "bresp", "bpar", "rid", "rdata", "rresp", "rlast", "rdata_par",
                     "rctl_par")

SHARED_INPUTS = (
    "s_apb_paddr", "s_apb_psel", "s_apb_penable", "s_apb_pwrite", "s_apb_pwdata", "s_apb_pstrb",
    "s_apb_pprot", "clear_flags", "fab_req_crd_i", "fab_dato_crd_i", "fab_srsp_crd_i",
    "fab_snp_valid_i", "fab_snp_flit_i", "fab_snp_par_i", "fab_rsp_valid_i", "fab_rsp_flit_i",
    "fab_rsp_par_i", "fab_dati_valid_i", "fab_dati_hdr_i", "fab_dati_hpar_i", "fab_dati_data_i",
    "fab_dati_dpar_i", "fab_link_ack_i",
)
SHARED_CONTROL_OUTPUTS = (
    "s_apb_pready", "fab_req_valid_o", "fab_dato_valid_o", "fab_srsp_valid_o", "fab_snp_crd_o",
    "fab_rsp_crd_o", "fab_dati_crd_o", "fab_link_req_o", "fault_irq_o", "fault_fatal_o",
    "fault_event_o", "fault_code_o",
)
SHARED_OTHER_OUTPUTS = (
    "s_apb_prdata", "s_apb_pslverr", "fab_req_flit_o", "fab_req_par_o", "fab_dato_hdr_o",
    "fab_dato_hpar_o", "fab_dato_data_o", "fab_dato_dpar_o", "fab_srsp_flit_o", "fab_srsp_par_o",
)


def unknown(handle):
    return not handle.value.is_resolvable


async def check_outputs_after_reset(dut, prefixes, injection_pins, no_index, clock_ns):
    """Every input idle and known, then each control output is checked on every falling edge
    from the third reset cycle on."""
    Clock(dut.clk, clock_ns, unit="ns").start()
    for name in SHARED_INPUTS:
        getattr(dut, name).value = 0
    for prefix in prefixes:
        for name in AXI_INPUTS:
            getattr(dut, f"{prefix}{name}").value = 0
    for pins in injection_pins:
        getattr(dut, pins[0]).value = no_index
        for name in pins[1:]:
            getattr(dut, name).value = 0
    dut.rst_n.value = 0

    control = list(SHARED_CONTROL_OUTPUTS)
    other = list(SHARED_OTHER_OUTPUTS)
    for prefix in prefixes:
        control += [f"{prefix}{name}" for name in AXI_CONTROL_OUTPUTS]
        other += [f"{prefix}{name}" for name in AXI_OTHER_OUTPUTS]

    first_unknown = {}
    await ClockCycles(dut.clk, 2)
    for cycle in range(RESET_CYCLES + CHECK_CYCLES):
        if cycle == RESET_CYCLES:
            dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        for name in control:
            if name not in first_unknown and unknown(getattr(dut, name)):
                first_unknown[name] = cycle - RESET_CYCLES

    # Data outputs may stay unknown while their valid is low; they are listed, not judged
    idle_unknown = [name for name in other if unknown(getattr(dut, name))]
    dut._log.info("outputs without a valid that are still unknown: %s", idle_unknown or "none")
    for name, cycle in sorted(first_unknown.items()):
        dut._log.error("%s unknown at cycle %d after the reset release", name, cycle)
    assert not first_unknown, f"control outputs unknown after reset: {sorted(first_unknown)}"
    dut._log.info("%d control outputs known from reset to %d cycles after it", len(control),
                  CHECK_CYCLES)
