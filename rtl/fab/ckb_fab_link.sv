// Four-phase link handshake with the fabric.
module ckb_fab_link
  import ckb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output logic link_req_o,
    input  logic link_ack_i,
    input  logic link_en_i,

    output logic link_ok_o,  // traffic may flow this cycle
    output logic crd_en_o,   // fabric credits are counted
    output logic link_up_o,
    output logic lost_o      // acknowledge fell while enabled and up
);

  ckb_link_e state_q, state_d;
  logic ack_q;
  logic en_q;
  logic lost_q;
  logic lost_d;
  logic up_q;  // state is LINK_UP, in a flop of its own to keep the decode off the engines' paths

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q <= 1'b0;
      en_q  <= 1'b0;
    end else begin
      ack_q <= link_ack_i;
      en_q  <= link_en_i;
    end
  end

  // HANDSHAKE
  always_comb begin
    state_d = state_q;
    lost_d  = 1'b0;
    unique case (state_q)
      LINK_DOWN: begin
        if (en_q && !ack_q) begin
          state_d = LINK_WAIT;
        end
      end
      LINK_WAIT: begin
        if (!en_q) begin
          state_d = LINK_DOWN;
        end else if (ack_q) begin
          state_d = LINK_UP;
        end
      end
      LINK_UP: begin
        if (!en_q || !ack_q) begin
          state_d = LINK_DOWN;
          lost_d  = en_q;
        end
      end
      default: state_d = LINK_DOWN;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LINK_DOWN;
      lost_q  <= 1'b0;
      up_q    <= 1'b0;
    end else begin
      state_q <= state_d;
      lost_q  <= lost_d;
      up_q    <= (state_d == LINK_UP);
    end
  end

  assign link_req_o = (state_q != LINK_DOWN);
  assign link_ok_o  = up_q && ack_q && en_q;
  // The fabric may return credits in the cycle it raises the acknowledge.
  assign crd_en_o   = (state_q != LINK_DOWN) && ack_q && en_q;
  assign link_up_o  = up_q;
  assign lost_o     = lost_q;

  `include "ckb_assert.svh"
  `CKB_ASSERT_KNOWN(a_state_known, state_q)
  `CKB_ASSERT(a_req_before_up, (state_q == LINK_UP) |-> $past(state_q != LINK_DOWN))
  `CKB_ASSERT(a_ok_implies_up, link_ok_o |-> link_up_o)
  `CKB_ASSERT(a_up_matches_state, up_q == (state_q == LINK_UP))

endmodule
