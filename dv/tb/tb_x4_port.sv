// Per-port harness logic of the four-port testbench: parity with injection, counts and checks.
module tb_x4_port
  import ckb_pkg::*;
#(
    parameter int unsigned DataW = 128,
    parameter int unsigned IdW = 4,
    parameter int unsigned CountW = 32,
    localparam int unsigned StrbW = DataW / 8
) (
    input logic clk,
    input logic rst_n,

    // AXI AS SEEN AT THE PINS
    input logic               awvalid,
    input logic               awready,
    input logic [    IdW-1:0] awid,
    input logic [  AddrW-1:0] awaddr,
    input logic [AxiLenW-1:0] awlen,
    input logic [        2:0] awsize,
    input logic [        1:0] awburst,
    input logic               awlock,
    input logic [        3:0] awcache,
    input logic [        2:0] awprot,
    input logic [        3:0] awqos,
    input logic               wvalid,
    input logic               wready,
    input logic [  DataW-1:0] wdata,
    input logic [  StrbW-1:0] wstrb,
    input logic               wlast,
    input logic               bvalid,
    input logic               bready,
    input logic [    IdW-1:0] bid,
    input logic [        1:0] bresp,
    input logic [        1:0] bpar,
    input logic               arvalid,
    input logic               arready,
    input logic [    IdW-1:0] arid,
    input logic [  AddrW-1:0] araddr,
    input logic [AxiLenW-1:0] arlen,
    input logic [        2:0] arsize,
    input logic [        1:0] arburst,
    input logic               arlock,
    input logic [        3:0] arcache,
    input logic [        2:0] arprot,
    input logic [        3:0] arqos,
    input logic               rvalid,
    input logic               rready,
    input logic [    IdW-1:0] rid,
    input logic [  DataW-1:0] rdata,
    input logic [        1:0] rresp,
    input logic               rlast,
    input logic [  StrbW-1:0] rdata_par,
    input logic [        1:0] rctl_par,

    // PARITY TO THE BRIDGE
    output logic [  AddrBytes-1:0] awaddr_par,
    output logic [AxiCtlBytes-1:0] awctl_par,
    output logic [      StrbW-1:0] wdata_par,
    output logic [    StrbW/8-1:0] wstrb_par,
    output logic                   wlast_par,
    output logic [  AddrBytes-1:0] araddr_par,
    output logic [AxiCtlBytes-1:0] arctl_par,

    // INJECTION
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

    // COUNTS AND CHECKS
    output logic [CountW-1:0] aw_count,
    output logic [CountW-1:0] w_count,
    output logic [CountW-1:0] ar_count,
    output logic [       1:0] b_par_bad,
    output logic [ StrbW-1:0] r_dpar_bad,
    output logic [       1:0] r_cpar_bad,
    output logic              b_rule_bad,  // B dropped or changed while stalled
    output logic              r_rule_bad
);

  // HANDSHAKE COUNTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= '0;
      w_count  <= '0;
      ar_count <= '0;
    end else begin
      if (awvalid && awready) aw_count <= aw_count + 1'b1;
      if (wvalid && wready) w_count <= w_count + 1'b1;
      if (arvalid && arready) ar_count <= ar_count + 1'b1;
    end
  end

  // AW AND AR PARITY
  logic [AxiCtlBytes*8-1:0] awctl_bytes;
  logic [AxiCtlBytes*8-1:0] arctl_bytes;

  assign awctl_bytes = axi_ctl_bytes(
      AxiIdW'(awid), awlen, awsize, awburst, awlock, awcache, awqos, awprot
  );
  assign arctl_bytes = axi_ctl_bytes(
      AxiIdW'(arid), arlen, arsize, arburst, arlock, arcache, arqos, arprot
  );

  always_comb begin
    awaddr_par = odd_par_addr(awaddr);
    araddr_par = odd_par_addr(araddr);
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
  always_comb begin
    for (int unsigned i = 0; i < StrbW; i++) begin
      wdata_par[i] = odd_par8(wdata[8*i+:8]);
    end
    for (int unsigned j = 0; j < StrbW / 8; j++) begin
      wstrb_par[j] = odd_par8(wstrb[8*j+:8]);
    end
    wlast_par = odd_par8({7'd0, wlast});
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
    if (bvalid) begin
      b_par_bad[0] = bpar[0] != odd_par8(8'(bid));
      b_par_bad[1] = bpar[1] != odd_par8({6'd0, bresp});
    end
    if (rvalid) begin
      for (int unsigned i = 0; i < StrbW; i++) begin
        r_dpar_bad[i] = rdata_par[i] != odd_par8(rdata[8*i+:8]);
      end
      r_cpar_bad[0] = rctl_par[0] != odd_par8(8'(rid));
      r_cpar_bad[1] = rctl_par[1] != odd_par8({5'd0, rlast, rresp});
    end
  end

  // AXI RESPONSE RULES
  logic b_stalled_q;
  logic r_stalled_q;
  logic [IdW+1:0] b_held_q;
  logic [IdW+DataW+2:0] r_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_stalled_q <= 1'b0;
      r_stalled_q <= 1'b0;
      b_held_q    <= '0;
      r_held_q    <= '0;
      b_rule_bad  <= 1'b0;
      r_rule_bad  <= 1'b0;
    end else begin
      b_stalled_q <= bvalid && !bready;
      r_stalled_q <= rvalid && !rready;
      b_held_q    <= {bid, bresp};
      r_held_q    <= {rid, rdata, rresp, rlast};
      if (b_stalled_q && (!bvalid || b_held_q != {bid, bresp})) begin
        b_rule_bad <= 1'b1;
      end
      if (r_stalled_q && (!rvalid || r_held_q != {rid, rdata, rresp, rlast})) begin
        r_rule_bad <= 1'b1;
      end
    end
  end

endmodule
