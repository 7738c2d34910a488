// Ordering domains, sequence numbers, chain links and head tokens of the write trackers.
module ckb_order_chain
  import ckb_pkg::*;
  import ckb_wr_pkg::*;
#(
    parameter  int unsigned NumPorts = 1,
    parameter  int unsigned NumTrk   = NumWrTrk,
    localparam int unsigned TrkIdxW  = (NumTrk > 1) ? $clog2(NumTrk) : 1
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input ckb_dmode_e [NumPorts-1:0] dmode_i,

    // DOMAIN OF AN ENTRY
    input  logic [ PortW-1:0] entry_port_i,
    input  logic [AxiIdW-1:0] entry_id_i,
    output logic [  DomW-1:0] entry_dom_o,
    output logic              entry_ordered_o,

    // TAIL AND SEQUENCE OF A DOMAIN
    input  logic [   DomW-1:0] look_dom_i,
    output logic [   SeqW-1:0] look_seq_o,
    output logic               look_tail_live_o,
    output logic [TrkIdxW-1:0] look_tail_o,

    // NEW TRACKER
    input logic               link_valid_i,
    input logic [TrkIdxW-1:0] link_trk_i,
    input logic [   DomW-1:0] link_dom_i,
    input logic               link_ordered_i,

    // TOKEN PASS
    input  logic               pass_valid_i,
    input  logic [TrkIdxW-1:0] pass_trk_i,
    output logic [ NumTrk-1:0] head_o,

    // FAILED DOMAINS
    input  logic              fail_a_valid_i,         // dropped entry
    input  logic [  DomW-1:0] fail_a_dom_i,
    input  logic [  SeqW-1:0] fail_a_tag_i,
    input  logic              fail_b_valid_i,         // line ended unwritten in the commit stage
    input  logic [  DomW-1:0] fail_b_dom_i,
    input  logic [  SeqW-1:0] fail_b_tag_i,
    input  logic [NumDom-1:0] fail_clr_i,
    output logic [NumDom-1:0] failed_o,
    output logic [  SeqW-1:0] fail_tag_o    [NumDom]
);

  // DOMAIN MAP
  ckb_dmode_e entry_mode;
  logic [DomW-1:0] per_id_dom;
  logic [DomW-1:0] per_port_dom;

  assign entry_mode = dmode_i[(NumPorts>1)?entry_port_i : '0];

  always_comb begin
    if (NumPorts > 1) begin
      per_id_dom   = {entry_port_i, entry_id_i[3:0]};
      per_port_dom = {entry_port_i, 4'd0};
    end else begin
      per_id_dom   = entry_id_i;
      per_port_dom = '0;
    end
  end

  assign entry_dom_o = (entry_mode == DMODE_PER_PORT) ? per_port_dom : per_id_dom;
  assign entry_ordered_o = (entry_mode == DMODE_PER_ID) || (entry_mode == DMODE_PER_PORT);

  // DOMAIN STATE
  logic [SeqW-1:0] seq_q[NumDom];
  logic [NumDom-1:0] tail_valid_q;
  logic [TrkIdxW-1:0] tail_q[NumDom];
  logic [NumDom-1:0] failed_q;

  logic look_tail_passing;

  assign look_seq_o = seq_q[look_dom_i];
  assign look_tail_o = tail_q[look_dom_i];
  assign look_tail_passing = pass_valid_i && (pass_trk_i == tail_q[look_dom_i]);
  assign look_tail_live_o = tail_valid_q[look_dom_i] && !look_tail_passing;

  logic link_tail_live;
  logic link_tail_passing;

  assign link_tail_passing = pass_valid_i && (pass_trk_i == tail_q[link_dom_i]);
  assign link_tail_live = link_ordered_i && tail_valid_q[link_dom_i] && !link_tail_passing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned d = 0; d < NumDom; d++) begin
        seq_q[d]  <= '0;
        tail_q[d] <= '0;
      end
      tail_valid_q <= '0;
    end else begin
      for (int unsigned d = 0; d < NumDom; d++) begin
        if (pass_valid_i && tail_valid_q[d] && (tail_q[d] == pass_trk_i)) begin
          tail_valid_q[d] <= 1'b0;
        end
        if (link_valid_i && (link_dom_i == DomW'(d))) begin
          seq_q[d] <= seq_q[d] + 1'b1;
          if (link_ordered_i) begin
            tail_valid_q[d] <= 1'b1;
            tail_q[d] <= link_trk_i;
          end
        end
      end
    end
  end

  // CHAIN LINKS
  // Each tracker keeps its predecessor and becomes head when that one passes.
  logic [NumTrk-1:0] head_q;
  logic [NumTrk-1:0] pred_valid_q;
  logic [TrkIdxW-1:0] pred_q[NumTrk];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      pred_valid_q <= '0;
      for (int unsigned t = 0; t < NumTrk; t++) begin
        pred_q[t] <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < NumTrk; t++) begin
        if (link_valid_i && (link_trk_i == TrkIdxW'(t))) begin
          head_q[t] <= !link_tail_live;
          pred_valid_q[t] <= link_tail_live;
          pred_q[t] <= tail_q[link_dom_i];
        end else if (pred_valid_q[t] && pass_valid_i && (pred_q[t] == pass_trk_i)) begin
          head_q[t] <= 1'b1;
          pred_valid_q[t] <= 1'b0;
        end
      end
    end
  end

  assign head_o = head_q;

  // FAILED DOMAINS
  // A failure covers the line that caused it and every younger line of the domain, by line tag,
  // so older lines still waiting for the head are written. Tags do not advance while the domain
  // is failed, because new writes of a failed domain take no tracker.
  logic [SeqW-1:0] fail_tag_q[NumDom];
  logic b_older_a;

  // The three tag comparisons run side by side, so the commit stage's failure does not wait for
  // the intake's one in the same cycle.
  assign b_older_a = tag_older(fail_b_tag_i, fail_a_tag_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q <= '0;
      for (int unsigned d = 0; d < NumDom; d++) begin
        fail_tag_q[d] <= '0;
      end
    end else begin
      for (int unsigned d = 0; d < NumDom; d++) begin
        logic set_a, set_b, take_a, take_b, b_older;
        set_a   = fail_a_valid_i && (fail_a_dom_i == DomW'(d));
        set_b   = fail_b_valid_i && (fail_b_dom_i == DomW'(d));
        take_a  = set_a && (!failed_q[d] || tag_older(fail_a_tag_i, fail_tag_q[d]));
        b_older = take_a ? b_older_a : tag_older(fail_b_tag_i, fail_tag_q[d]);
        take_b  = set_b && ((!failed_q[d] && !set_a) || b_older);
        if (set_a || set_b) begin
          failed_q[d] <= 1'b1;
        end else if (fail_clr_i[d]) begin
          failed_q[d] <= 1'b0;
        end
        if (take_b) begin
          fail_tag_q[d] <= fail_b_tag_i;
        end else if (take_a) begin
          fail_tag_q[d] <= fail_a_tag_i;
        end
      end
    end
  end

  assign failed_o   = failed_q;
  assign fail_tag_o = fail_tag_q;

  `include "ckb_assert.svh"
  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  `CKB_ASSERT(a_link_known, link_valid_i |-> !$isunknown({link_trk_i, link_dom_i}))
  `CKB_ASSERT(a_no_head_pred, (head_q & pred_valid_q) == '0)
  `CKB_ASSERT(a_pass_known, pass_valid_i |-> !$isunknown(pass_trk_i))

  // verilator lint_on SYNCASYNCNET

endmodule
