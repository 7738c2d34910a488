// Four-phase link handshake on the home's side of one agent link.
module ckb_hn_port_link
  import ckb_hn_port_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic link_req_i,
    output logic link_ack_o,

    input logic init_done_i,
    input logic take_down_i,
    input logic down_done_i,

    output logic up_o,    // acknowledge high, traffic flows
    output logic live_o,  // up and staying up, outbound transfers may load the pins
    output logic down_o,  // drop seen, acknowledge not yet raised again
    output logic sink_o   // not up: outbound requests are taken and dropped
);

  ckb_hn_link_e state_q, state_d;
  logic req_q;
  logic up_q;
  logic sink_q;
  logic [DownSettleW-1:0] settle_q, settle_d;
  logic settled;
  logic may_rise;

  // PIN REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= 1'b0;
    end else begin
      req_q <= link_req_i;
    end
  end

  // HANDSHAKE
  assign settled  = (settle_q == DownSettleW'(DownSettle));
  assign may_rise = req_q && init_done_i && !take_down_i && down_done_i;

  always_comb begin
    state_d  = state_q;
    settle_d = settle_q;
    unique case (state_q)
      HN_LINK_IDLE: begin
        if (may_rise) begin
          state_d = HN_LINK_UP;
        end
      end
      HN_LINK_UP: begin
        if (!req_q || take_down_i) begin
          state_d  = HN_LINK_DOWN;
          settle_d = '0;
        end
      end
      HN_LINK_DOWN: begin
        if (!settled) begin
          settle_d = settle_q + 1'b1;
        end else if (may_rise) begin
          state_d = HN_LINK_UP;
        end
      end
      default: state_d = HN_LINK_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= HN_LINK_IDLE;
      settle_q <= '0;
      up_q     <= 1'b0;
      sink_q   <= 1'b0;
    end else begin
      state_q  <= state_d;
      settle_q <= settle_d;
      up_q     <= (state_d == HN_LINK_UP);
      sink_q   <= (state_d != HN_LINK_UP);
    end
  end

  assign link_ack_o = up_q;
  assign up_o       = up_q;
  assign live_o     = up_q && req_q && !take_down_i;
  assign down_o     = (state_q == HN_LINK_DOWN);
  assign sink_o     = sink_q;

  `include "ckb_assert.svh"
  `CKB_ASSERT_KNOWN(a_state_known, state_q)
  `CKB_ASSERT(a_up_matches_state, up_q == (state_q == HN_LINK_UP))
  `CKB_ASSERT(a_sink_not_up, !(sink_q && up_q))
  `CKB_ASSERT(a_settle_range, settle_q <= DownSettleW'(DownSettle))
  `CKB_ASSERT(a_rise_needs_request, $rose(up_q) |-> $past(req_q))
  `CKB_ASSERT(a_rise_after_init, $rose(up_q) |-> $past(init_done_i))
  `CKB_ASSERT(a_rise_not_held, $rose(up_q) |-> $past(!take_down_i))
  `CKB_ASSERT(a_down_holds_ack_low, down_o |-> !link_ack_o)
  `CKB_ASSERT(a_drop_enters_down, $fell(up_q) |-> down_o)
  `CKB_ASSERT(a_no_early_rise, (down_o && !settled) |=> !up_q)
  `CKB_COVER(c_agent_drop, (state_q == HN_LINK_UP) && !req_q)
  `CKB_COVER(c_home_drop, (state_q == HN_LINK_UP) && req_q && take_down_i)
  `CKB_COVER(c_rise_again, down_o && (state_d == HN_LINK_UP))

endmodule
