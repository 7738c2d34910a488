// REQ channel: release class ahead of acquire class, with a bound on acquire starvation.
module ckb_fab_req
  import ckb_pkg::*;
#(
    parameter int unsigned StarveLimit = 8  // release flits an eligible acquire flit waits behind
) (
    input logic clk_i,
    input logic rst_ni,

    input logic link_ok_i,
    input logic acq_crd_ok_i,
    input logic rel_crd_ok_i,

    // ENGINES
    input  logic                      wr_acq_valid_i,
    output logic                      wr_acq_ready_o,
    input  ckb_flit_t                 wr_acq_flit_i,
    input  logic      [AddrBytes-1:0] wr_acq_apar_i,
    input  logic                      rd_acq_valid_i,
    output logic                      rd_acq_ready_o,
    input  ckb_flit_t                 rd_acq_flit_i,
    input  logic      [AddrBytes-1:0] rd_acq_apar_i,
    input  logic                      rel_valid_i,
    output logic                      rel_ready_o,
    input  ckb_flit_t                 rel_flit_i,
    input  logic      [AddrBytes-1:0] rel_apar_i,

    // SELECTED FLIT
    output logic                      send_o,
    output logic                      acq_sent_o,
    output logic                      rel_sent_o,
    output ckb_flit_t                 flit_o,
    output logic      [FlitBytes-1:0] par_o,
    output ckb_obs_t                  obs_wrline_o
);

  localparam int unsigned RunW = $clog2(StarveLimit + 1);

  logic       acq_elig;
  logic       rel_elig;
  logic       pick_acq;
  logic       pick_rel;
  logic [1:0] acq_req;
  logic [1:0] acq_gnt;
  logic       acq_gnt_idx;
  logic       acq_gnt_valid;
  logic [RunW-1:0] rel_run_q, rel_run_d;
  ckb_flit_t                 acq_flit;
  logic      [AddrBytes-1:0] acq_apar;
  ckb_flit_t                 sel_flit;
  logic      [AddrBytes-1:0] sel_apar;
  ckb_obs_t obs_q, obs_d;

  // ACQUIRE ROUND ROBIN
  assign acq_req = {rd_acq_valid_i, wr_acq_valid_i};

  ckb_rr_arb #(
      .N(2)
  ) u_acq_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (acq_req),
      .advance_i  (pick_acq),
      .gnt_o      (acq_gnt),
      .gnt_idx_o  (acq_gnt_idx),
      .gnt_valid_o(acq_gnt_valid)
  );

  // CLASS PRIORITY
  // Release flits win, except that after StarveLimit release flits sent in a row while an acquire
  // flit held a credit, that acquire flit goes next.
  assign acq_elig = link_ok_i && acq_crd_ok_i && acq_gnt_valid;
  assign rel_elig = link_ok_i && rel_crd_ok_i && rel_valid_i;
  assign pick_acq = acq_elig && (!rel_elig || (rel_run_q == RunW'(StarveLimit)));
  assign pick_rel = rel_elig && !pick_acq;

  assign wr_acq_ready_o = pick_acq && acq_gnt[0];
  assign rd_acq_ready_o = pick_acq && acq_gnt[1];
  assign rel_ready_o    = pick_rel;

  always_comb begin
    rel_run_d = rel_run_q;
    if (!link_ok_i || pick_acq) begin
      rel_run_d = '0;
    end else if (pick_rel && acq_elig) begin
      rel_run_d = rel_run_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_run_q <= '0;
    end else begin
      rel_run_q <= rel_run_d;
    end
  end

  // FLIT AND PARITY
  // Address bytes keep the parity carried from the AXI pins, and every other byte gets fresh parity.
  assign acq_flit = acq_gnt_idx ? rd_acq_flit_i : wr_acq_flit_i;
  assign acq_apar = acq_gnt_idx ? rd_acq_apar_i : wr_acq_apar_i;

  always_comb begin
    sel_flit = pick_rel ? rel_flit_i : acq_flit;
    sel_apar = pick_rel ? rel_apar_i : acq_apar;
    sel_flit.rel_class = pick_rel;
    par_o = odd_par_flit(sel_flit);
    par_o[FlitAddrByte+:AddrBytes] = sel_apar;
  end

  assign flit_o     = sel_flit;
  assign send_o     = pick_acq || pick_rel;
  assign acq_sent_o = pick_acq;
  assign rel_sent_o = pick_rel;

  // WRITE-LINE OBSERVATION
  always_comb begin
    obs_d = '0;
    if (pick_rel && (rel_flit_i.op == OP_WR_LINE)) begin
      obs_d.valid   = 1'b1;
      obs_d.ordered = rel_flit_i.ordered;
      obs_d.domain  = rel_flit_i.domain;
      obs_d.seq     = rel_flit_i.seq;
      obs_d.txn     = rel_flit_i.txn;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obs_q <= '0;
    end else begin
      obs_q <= obs_d;
    end
  end

  assign obs_wrline_o = obs_q;

  `include "ckb_assert.svh"
  `CKB_ASSERT(a_one_class, !(pick_acq && pick_rel))
  `CKB_ASSERT(a_run_range, rel_run_q <= RunW'(StarveLimit))
  `CKB_COVER(c_starve_bound, pick_acq && rel_elig)
  `CKB_ASSERT(a_starve_bound, acq_elig && (rel_run_q == RunW'(StarveLimit)) |-> pick_acq)
  // Engines may withdraw a request while the link is down.
  `CKB_ASSERT_HANDSHAKE(a_wr_acq_hs, wr_acq_valid_i, wr_acq_ready_o, wr_acq_flit_i, clk_i,
                        (rst_ni && link_ok_i))
  `CKB_ASSERT_HANDSHAKE(a_rel_hs, rel_valid_i, rel_ready_o, rel_flit_i, clk_i,
                        (rst_ni && link_ok_i))

`ifndef SYNTHESIS
  // A forced end drops the read engine's whole queue, so a waiting read-once may be withdrawn. It
  // is then the last one offered until the link goes down, and one still offered keeps its flit.
  logic rd_wait_q;
  logic rd_dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_wait_q    <= 1'b0;
      rd_dropped_q <= 1'b0;
    end else begin
      rd_wait_q    <= link_ok_i && rd_acq_valid_i && !rd_acq_ready_o;
      rd_dropped_q <= link_ok_i && (rd_dropped_q || (rd_wait_q && !rd_acq_valid_i));
    end
  end

  `CKB_ASSERT(a_rd_acq_stable, (rd_wait_q && rd_acq_valid_i) |-> $stable(rd_acq_flit_i), clk_i,
              (rst_ni && link_ok_i))
  `CKB_ASSERT(a_rd_acq_dropped, rd_dropped_q |-> !rd_acq_valid_i, clk_i, (rst_ni && link_ok_i))
`endif

endmodule
