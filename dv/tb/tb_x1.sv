// Testbench harness of the one-port bridge with cocotb signal names.
module tb_x1
  import ckb_pkg::*;
#(
    localparam int unsigned DataW = 256,
    localparam int unsigned IdW = 6,
    localparam int unsigned StrbW = DataW / 8,
    localparam int unsigned CountW = 32
) (
    input logic clk,
    input logic rst_n,

    // AXI4 AW
    input  logic               s_axi_awvalid,
    output logic               s_axi_awready,
    input  logic [    IdW-1:0] s_axi_awid,
    input  logic [  AddrW-1:0] s_axi_awaddr,
    input  logic [AxiLenW-1:0] s_axi_awlen,
    input  logic [        2:0] s_axi_awsize,
    input  logic [        1:0] s_axi_awburst,
    input  logic               s_axi_awlock,
    input  logic [        3:0] s_axi_awcache,
    input  logic [        2:0] s_axi_awprot,
    input  logic [        3:0] s_axi_awqos,

    // AXI4 W
    input  logic             s_axi_wvalid,
    output logic             s_axi_wready,
    input  logic [DataW-1:0] s_axi_wdata,
    input  logic [StrbW-1:0] s_axi_wstrb,
    input  logic             s_axi_wlast,

    // AXI4 B
    output logic           s_axi_bvalid,
    input  logic           s_axi_bready,
    output logic [IdW-1:0] s_axi_bid,
    output logic [    1:0] s_axi_bresp,
    output logic [    1:0] s_axi_bpar,

    // AXI4 AR
    input  logic               s_axi_arvalid,
    output logic               s_axi_arready,
    input  logic [    IdW-1:0] s_axi_arid,
    input  logic [  AddrW-1:0] s_axi_araddr,
    input  logic [AxiLenW-1:0] s_axi_arlen,
    input  logic [        2:0] s_axi_arsize,
    input  logic [        1:0] s_axi_arburst,
    input  logic               s_axi_arlock,
    input  logic [        3:0] s_axi_arcache,
    input  logic [        2:0] s_axi_arprot,
    input  logic [        3:0] s_axi_arqos,

    // AXI4 R
    output logic             s_axi_rvalid,
    input  logic             s_axi_rready,
    output logic [  IdW-1:0] s_axi_rid,
    output logic [DataW-1:0] s_axi_rdata,
    output logic [      1:0] s_axi_rresp,
    output logic             s_axi_rlast,
    output logic [StrbW-1:0] s_axi_rdata_par,
    output logic [      1:0] s_axi_rctl_par,

    // APB4
    input  logic [11:0] s_apb_paddr,
    input  logic        s_apb_psel,
    input  logic        s_apb_penable,
    input  logic        s_apb_pwrite,
    input  logic [31:0] s_apb_pwdata,
    input  logic [ 3:0] s_apb_pstrb,
    input  logic [ 2:0] s_apb_pprot,
    output logic        s_apb_pready,
    output logic [31:0] s_apb_prdata,
    output logic        s_apb_pslverr,

    // PARITY INJECTION
    // Each mask acts only on the transfer whose handshake count equals its index.
    input logic [  AddrBytes-1:0] inj_awaddr_par,
    input logic [AxiCtlBytes-1:0] inj_awctl_par,
    input logic [     CountW-1:0] inj_aw_index,
    input logic [      StrbW-1:0] inj_wdata_par,
    input logic [    StrbW/8-1:0] inj_wstrb_par,
    input logic                   inj_wlast_par,
    input logic [     CountW-1:0] inj_w_index,
    input logic [  AddrBytes-1:0] inj_araddr_par,
    input logic [AxiCtlBytes-1:0] inj_arctl_par,
    input logic [     CountW-1:0] inj_ar_index,

    // HANDSHAKE COUNTS AND CHECKS
    output logic [CountW-1:0] aw_count,
    output logic [CountW-1:0] w_count,
    output logic [CountW-1:0] ar_count,
    output logic [       1:0] b_par_bad,
    output logic [ StrbW-1:0] r_dpar_bad,
    output logic [       1:0] r_cpar_bad,
    output logic [       3:0] proto_bad,
    input  logic              clear_flags,

    // FABRIC REQ
    output logic                 fab_req_valid_o,
    output logic [    FlitW-1:0] fab_req_flit_o,
    output logic [FlitBytes-1:0] fab_req_par_o,
    input  logic [          1:0] fab_req_crd_i,

    // FABRIC DAT OUT
    output logic                   fab_dato_valid_o,
    output logic [    DatHdrW-1:0] fab_dato_hdr_o,
    output logic [DatHdrBytes-1:0] fab_dato_hpar_o,
    output logic [      HalfW-1:0] fab_dato_data_o,
    output logic [  HalfBytes-1:0] fab_dato_dpar_o,
    input  logic                   fab_dato_crd_i,

    // FABRIC SRSP
    output logic                 fab_srsp_valid_o,
    output logic [    FlitW-1:0] fab_srsp_flit_o,
    output logic [FlitBytes-1:0] fab_srsp_par_o,
    input  logic                 fab_srsp_crd_i,

    // FABRIC SNP
    input  logic                 fab_snp_valid_i,
    input  logic [    FlitW-1:0] fab_snp_flit_i,
    input  logic [FlitBytes-1:0] fab_snp_par_i,
    output logic                 fab_snp_crd_o,

    // FABRIC RSP
    input  logic                 fab_rsp_valid_i,
    input  logic [    FlitW-1:0] fab_rsp_flit_i,
    input  logic [FlitBytes-1:0] fab_rsp_par_i,
    output logic                 fab_rsp_crd_o,

    // FABRIC DAT IN
    input  logic                   fab_dati_valid_i,
    input  logic [    DatHdrW-1:0] fab_dati_hdr_i,
    input  logic [DatHdrBytes-1:0] fab_dati_hpar_i,
    input  logic [      HalfW-1:0] fab_dati_data_i,
    input  logic [  HalfBytes-1:0] fab_dati_dpar_i,
    output logic                   fab_dati_crd_o,

    // FABRIC LINK
    output logic fab_link_req_o,
    input  logic fab_link_ack_i,

    // FAULTS
    output logic                  fault_irq_o,
    output logic                  fault_fatal_o,
    output logic                  fault_event_o,
    output logic [FaultCodeW-1:0] fault_code_o
);

  // HANDSHAKE COUNTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= '0;
      w_count  <= '0;
      ar_count <= '0;
    end else begin
      if (s_axi_awvalid && s_axi_awready) aw_count <= aw_count + 1'b1;
      if (s_axi_wvalid && s_axi_wready) w_count <= w_count + 1'b1;
      if (s_axi_arvalid && s_axi_arready) ar_count <= ar_count + 1'b1;
    end
  end

  // AW AND AR PARITY
  logic [AddrBytes-1:0] awaddr_par;
  logic [AxiCtlBytes-1:0] awctl_par;
  logic [AddrBytes-1:0] araddr_par;
  logic [AxiCtlBytes-1:0] arctl_par;
  logic [AxiCtlBytes*8-1:0] awctl_bytes;
  logic [AxiCtlBytes*8-1:0] arctl_bytes;

  assign awctl_bytes = axi_ctl_bytes(
      s_axi_awid,
      s_axi_awlen,
      s_axi_awsize,
      s_axi_awburst,
      s_axi_awlock,
      s_axi_awcache,
      s_axi_awqos,
      s_axi_awprot
  );
  assign arctl_bytes = axi_ctl_bytes(
      s_axi_arid,
      s_axi_arlen,
      s_axi_arsize,
      s_axi_arburst,
      s_axi_arlock,
      s_axi_arcache,
      s_axi_arqos,
      s_axi_arprot
  );

  always_comb begin
    awaddr_par = odd_par_addr(s_axi_awaddr);
    araddr_par = odd_par_addr(s_axi_araddr);
    for (int unsigned i = 0; i < AxiCtlBytes; i++) begin
      awctl_par[i] = odd_par8(awctl_bytes[8*i+:8]);
      arctl_par[i] = odd_par8(arctl_bytes[8*i+:8]);
    end
    if (aw_count == inj_aw_index) begin
      awaddr_par = awaddr_par ^ inj_awaddr_par;
      awctl_par  = awctl_par ^ inj_awctl_par;
    end
    if (ar_count == inj_ar_index) begin
      araddr_par = araddr_par ^ inj_araddr_par;
      arctl_par  = arctl_par ^ inj_arctl_par;
    end
  end

  // W PARITY
  logic [StrbW-1:0] wdata_par;
  logic [StrbW/8-1:0] wstrb_par;
  logic wlast_par;

  always_comb begin
    for (int unsigned i = 0; i < StrbW; i++) begin
      wdata_par[i] = odd_par8(s_axi_wdata[8*i+:8]);
    end
    for (int unsigned j = 0; j < StrbW / 8; j++) begin
      wstrb_par[j] = odd_par8(s_axi_wstrb[8*j+:8]);
    end
    wlast_par = odd_par8({7'd0, s_axi_wlast});
    if (w_count == inj_w_index) begin
      wdata_par = wdata_par ^ inj_wdata_par;
      wstrb_par = wstrb_par ^ inj_wstrb_par;
      wlast_par = wlast_par ^ inj_wlast_par;
    end
  end

  // B AND R PARITY CHECKS
  always_comb begin
    b_par_bad  = '0;
    r_dpar_bad = '0;
    r_cpar_bad = '0;
    if (s_axi_bvalid) begin
      b_par_bad[0] = s_axi_bpar[0] != odd_par8({2'd0, s_axi_bid});
      b_par_bad[1] = s_axi_bpar[1] != odd_par8({6'd0, s_axi_bresp});
    end
    if (s_axi_rvalid) begin
      for (int unsigned i = 0; i < StrbW; i++) begin
        r_dpar_bad[i] = s_axi_rdata_par[i] != odd_par8(s_axi_rdata[8*i+:8]);
      end
      r_cpar_bad[0] = s_axi_rctl_par[0] != odd_par8({2'd0, s_axi_rid});
      r_cpar_bad[1] = s_axi_rctl_par[1] != odd_par8({5'd0, s_axi_rlast, s_axi_rresp});
    end
  end

  // AXI RESPONSE RULES
  // Sticky flags: [0] B dropped or changed while stalled, [1] R likewise,
  // [2] a ready, valid or credit return (pready included) not low during reset, [3] unknown handshake output.
  logic b_stalled_q;
  logic r_stalled_q;
  logic [IdW+1:0] b_held_q;
  logic [IdW+DataW+2:0] r_held_q;
  logic b_rule_bad_q;
  logic r_rule_bad_q;
  logic reset_busy_q;
  logic unknown_q;
  logic in_reset_busy;
  logic handshake_unknown;

  assign in_reset_busy = s_axi_awready | s_axi_wready | s_axi_arready | s_axi_bvalid |
                         s_axi_rvalid | fab_req_valid_o | fab_dato_valid_o | fab_srsp_valid_o |
                         fab_snp_crd_o | fab_rsp_crd_o | fab_dati_crd_o | s_apb_pready;
  assign handshake_unknown = $isunknown(
      {s_axi_awready, s_axi_wready, s_axi_arready, s_axi_bvalid, s_axi_rvalid, s_apb_pready}
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_stalled_q  <= 1'b0;
      r_stalled_q  <= 1'b0;
      b_held_q     <= '0;
      r_held_q     <= '0;
      b_rule_bad_q <= 1'b0;
      r_rule_bad_q <= 1'b0;
      unknown_q    <= 1'b0;
    end else begin
      b_stalled_q <= s_axi_bvalid && !s_axi_bready;
      r_stalled_q <= s_axi_rvalid && !s_axi_rready;
      b_held_q    <= {s_axi_bid, s_axi_bresp};
      r_held_q    <= {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast};
      if (b_stalled_q && (!s_axi_bvalid || b_held_q != {s_axi_bid, s_axi_bresp})) begin
        b_rule_bad_q <= 1'b1;
      end
      if (r_stalled_q && (!s_axi_rvalid ||
                          r_held_q != {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast})) begin
        r_rule_bad_q <= 1'b1;
      end
      if (handshake_unknown) unknown_q <= 1'b1;
    end
  end

  // Not reset, so the flag survives the reset it reports on. The first edge of a reset is not
  // checked, because a two-state start can hold rst_n low with no falling edge.
  logic reset_seen_q;

  initial begin
    reset_busy_q = 1'b0;
    reset_seen_q = 1'b0;
  end

  // verilator lint_off SYNCASYNCNET
  always @(posedge clk) begin
    reset_seen_q <= !rst_n;
    if (clear_flags) begin
      reset_busy_q <= 1'b0;
    end else if (!rst_n && reset_seen_q && in_reset_busy !== 1'b0) begin
      reset_busy_q <= 1'b1;
    end
  end
  // verilator lint_on SYNCASYNCNET

  assign proto_bad = {unknown_q, reset_busy_q, r_rule_bad_q, b_rule_bad_q};

  // BRIDGE
  ckb_iob_x1 u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_awvalid_i     (s_axi_awvalid),
      .s_awready_o     (s_axi_awready),
      .s_awid_i        (s_axi_awid),
      .s_awaddr_i      (s_axi_awaddr),
      .s_awlen_i       (s_axi_awlen),
      .s_awsize_i      (s_axi_awsize),
      .s_awburst_i     (s_axi_awburst),
      .s_awlock_i      (s_axi_awlock),
      .s_awcache_i     (s_axi_awcache),
      .s_awprot_i      (s_axi_awprot),
      .s_awqos_i       (s_axi_awqos),
      .s_awaddr_par_i  (awaddr_par),
      .s_awctl_par_i   (awctl_par),
      .s_wvalid_i      (s_axi_wvalid),
      .s_wready_o      (s_axi_wready),
      .s_wdata_i       (s_axi_wdata),
      .s_wstrb_i       (s_axi_wstrb),
      .s_wlast_i       (s_axi_wlast),
      .s_wdata_par_i   (wdata_par),
      .s_wstrb_par_i   (wstrb_par),
      .s_wlast_par_i   (wlast_par),
      .s_bvalid_o      (s_axi_bvalid),
      .s_bready_i      (s_axi_bready),
      .s_bid_o         (s_axi_bid),
      .s_bresp_o       (s_axi_bresp),
      .s_bpar_o        (s_axi_bpar),
      .s_arvalid_i     (s_axi_arvalid),
      .s_arready_o     (s_axi_arready),
      .s_arid_i        (s_axi_arid),
      .s_araddr_i      (s_axi_araddr),
      .s_arlen_i       (s_axi_arlen),
      .s_arsize_i      (s_axi_arsize),
      .s_arburst_i     (s_axi_arburst),
      .s_arlock_i      (s_axi_arlock),
      .s_arcache_i     (s_axi_arcache),
      .s_arprot_i      (s_axi_arprot),
      .s_arqos_i       (s_axi_arqos),
      .s_araddr_par_i  (araddr_par),
      .s_arctl_par_i   (arctl_par),
      .s_rvalid_o      (s_axi_rvalid),
      .s_rready_i      (s_axi_rready),
      .s_rid_o         (s_axi_rid),
      .s_rdata_o       (s_axi_rdata),
      .s_rresp_o       (s_axi_rresp),
      .s_rlast_o       (s_axi_rlast),
      .s_rdata_par_o   (s_axi_rdata_par),
      .s_rctl_par_o    (s_axi_rctl_par),
      .paddr_i         (s_apb_paddr),
      .psel_i          (s_apb_psel),
      .penable_i       (s_apb_penable),
      .pwrite_i        (s_apb_pwrite),
      .pwdata_i        (s_apb_pwdata),
      .pstrb_i         (s_apb_pstrb),
      .pprot_i         (s_apb_pprot),
      .pready_o        (s_apb_pready),
      .prdata_o        (s_apb_prdata),
      .pslverr_o       (s_apb_pslverr),
      .fab_req_valid_o (fab_req_valid_o),
      .fab_req_flit_o  (fab_req_flit_o),
      .fab_req_par_o   (fab_req_par_o),
      .fab_req_crd_i   (fab_req_crd_i),
      .fab_dato_valid_o(fab_dato_valid_o),
      .fab_dato_hdr_o  (fab_dato_hdr_o),
      .fab_dato_hpar_o (fab_dato_hpar_o),
      .fab_dato_data_o (fab_dato_data_o),
      .fab_dato_dpar_o (fab_dato_dpar_o),
      .fab_dato_crd_i  (fab_dato_crd_i),
      .fab_srsp_valid_o(fab_srsp_valid_o),
      .fab_srsp_flit_o (fab_srsp_flit_o),
      .fab_srsp_par_o  (fab_srsp_par_o),
      .fab_srsp_crd_i  (fab_srsp_crd_i),
      .fab_snp_valid_i (fab_snp_valid_i),
      .fab_snp_flit_i  (fab_snp_flit_i),
      .fab_snp_par_i   (fab_snp_par_i),
      .fab_snp_crd_o   (fab_snp_crd_o),
      .fab_rsp_valid_i (fab_rsp_valid_i),
      .fab_rsp_flit_i  (fab_rsp_flit_i),
      .fab_rsp_par_i   (fab_rsp_par_i),
      .fab_rsp_crd_o   (fab_rsp_crd_o),
      .fab_dati_valid_i(fab_dati_valid_i),
      .fab_dati_hdr_i  (fab_dati_hdr_i),
      .fab_dati_hpar_i (fab_dati_hpar_i),
      .fab_dati_data_i (fab_dati_data_i),
      .fab_dati_dpar_i (fab_dati_dpar_i),
      .fab_dati_crd_o  (fab_dati_crd_o),
      .fab_link_req_o  (fab_link_req_o),
      .fab_link_ack_i  (fab_link_ack_i),
      .fault_irq_o     (fault_irq_o),
      .fault_fatal_o   (fault_fatal_o),
      .fault_event_o   (fault_event_o),
      .fault_code_o    (fault_code_o)
  );

endmodule
