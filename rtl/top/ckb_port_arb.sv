// Port arbiter of the four-port variant: weighted picks into the engines under per-port caps.
module ckb_port_arb
  import ckb_pkg::*;
#(
    parameter  int unsigned NumPorts = 4,
    localparam int unsigned PortIdxW = (NumPorts > 1) ? $clog2(NumPorts) : 1
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input ckb_qos_t [NumPorts-1:0] qos_i,
    input logic                    flush_i, // flush or safe state

    // WRITE ENTRIES
    input  logic       [NumPorts-1:0] fe_wline_valid_i,
    output logic       [NumPorts-1:0] fe_wline_ready_o,
    input  ckb_wline_t [NumPorts-1:0] fe_wline_i,
    output logic                      wline_valid_o,
    input  logic                      wline_ready_i,
    output ckb_wline_t                wline_o,
    input  logic       [NumPorts-1:0] wr_trk_skip_i,     // entry left the intake without a tracker
    input  logic       [NumPorts-1:0] wr_trk_free_i,     // tracker of the port ended
    input  logic       [NumPorts-1:0] b_done_i,          // B handshake at the pins

    // READ PIECES
    input  logic       [NumPorts-1:0] fe_rline_valid_i,
    output logic       [NumPorts-1:0] fe_rline_ready_o,
    input  ckb_rline_t [NumPorts-1:0] fe_rline_i,
    output logic                      rline_valid_o,
    input  logic                      rline_ready_i,
    output ckb_rline_t                rline_o,
    input  logic       [NumPorts-1:0] r_take_i,          // beat handed from the engine to the port
    input  logic       [NumPorts-1:0] r_take_end_i,      // that beat ends its piece
    input  logic       [NumPorts-1:0] r_done_i,          // R handshake at the pins
    input  logic       [NumPorts-1:0] r_done_last_i
);

  localparam int unsigned TrkCntW = TrkW + 1;
  localparam int unsigned SlotCntW = WrSlotW + 1;
  localparam int unsigned EndDepth = 4;  // twice the two beats the port's R slice can hold

  logic [3:0] weight[NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_weight
    assign weight[p] = qos_i[p].weight;
  end

  // CAPS IN FORCE
  // From a flush until resume a cap of 0 acts as 1. The entries it held must reach the engines,
  // which end them SLVERR, and a cap of 1 still keeps a stalled port from filling a pool.
  ckb_qos_t [NumPorts-1:0] cap;

  always_comb begin
    cap = qos_i;
    if (flush_i) begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (qos_i[p].wr_trk_cap == '0) begin
          cap[p].wr_trk_cap = TrkW'(1);
        end
        if (qos_i[p].rd_trk_cap == '0) begin
          cap[p].rd_trk_cap = TrkW'(1);
        end
        if (qos_i[p].wr_slot_cap == '0) begin
          cap[p].wr_slot_cap = WrSlotW'(1);
        end
        if (qos_i[p].rd_slot_cap == '0) begin
          cap[p].rd_slot_cap = (RdSlotW + 1)'(1);
        end
      end
    end
  end

  // PIECE ENDS AT THE PINS
  // Beats leave the port's R slice in the order they entered it, so a flag queue per port tells
  // which pin beat ends a piece.
  logic [NumPorts-1:0] end_push_ready;
  logic [NumPorts-1:0] end_pop_valid;
  logic [NumPorts-1:0] end_at_pin;
  logic [NumPorts-1:0] piece_left;

  for (genvar p = 0; p < NumPorts; p++) begin : g_end
    // Occupancy output unused
    // verilator lint_off PINCONNECTEMPTY
    ckb_fifo #(
        .Width(1),
        .Depth(EndDepth)
    ) u_end (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (1'b0),
        .push_valid_i(r_take_i[p]),
        .push_ready_o(end_push_ready[p]),
        .push_data_i (r_take_end_i[p]),
        .pop_valid_o (end_pop_valid[p]),
        .pop_ready_i (r_done_i[p]),
        .pop_data_o  (end_at_pin[p]),
        .count_o     ()
    );
    // verilator lint_on PINCONNECTEMPTY

    assign piece_left[p] = r_done_i[p] && end_at_pin[p];
  end

  // WRITE CAPS
  logic [TrkCntW-1:0] wr_trk_q[NumPorts];
  logic [SlotCntW-1:0] wr_slot_q[NumPorts];
  logic [NumPorts-1:0] wr_req;
  logic [NumPorts-1:0] wr_gnt;
  logic [PortIdxW-1:0] wr_gnt_idx;
  logic wr_gnt_valid;
  logic wr_out_ready;
  logic wr_send;

  for (genvar p = 0; p < NumPorts; p++) begin : g_wr_req
    assign wr_req[p] = fe_wline_valid_i[p] && (wr_trk_q[p] < TrkCntW'(cap[p].wr_trk_cap)) &&
        (!fe_wline_i[p].first || (wr_slot_q[p] < SlotCntW'(cap[p].wr_slot_cap)));
  end

  ckb_port_arb_wrr #(
      .N(NumPorts)
  ) u_wr_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (wr_req),
      .weight_i   (weight),
      .advance_i  (wr_send),
      .gnt_o      (wr_gnt),
      .gnt_idx_o  (wr_gnt_idx),
      .gnt_valid_o(wr_gnt_valid)
  );

  assign wr_send = wr_gnt_valid && wr_out_ready;
  assign fe_wline_ready_o = wr_gnt & {NumPorts{wr_out_ready}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        wr_trk_q[p]  <= '0;
        wr_slot_q[p] <= '0;
      end
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        wr_trk_q[p] <= wr_trk_q[p] + TrkCntW'(wr_send && wr_gnt[p]) -
            TrkCntW'(wr_trk_skip_i[p]) - TrkCntW'(wr_trk_free_i[p]);
        wr_slot_q[p] <= wr_slot_q[p] + SlotCntW'(wr_send && wr_gnt[p] && fe_wline_i[p].first) -
            SlotCntW'(b_done_i[p]);
      end
    end
  end

  // WRITE OUTPUT SLICE
  ckb_skid #(
      .Width($bits(ckb_wline_t))
  ) u_wr_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wr_gnt_valid),
      .in_ready_o (wr_out_ready),
      .in_data_i  (fe_wline_i[wr_gnt_idx]),
      .out_valid_o(wline_valid_o),
      .out_ready_i(wline_ready_i),
      .out_data_o (wline_o)
  );

  // READ CAPS
  logic [TrkCntW-1:0] rd_trk_q[NumPorts];
  logic [SlotCntW-1:0] rd_slot_q[NumPorts];
  logic [NumPorts-1:0] rd_req;
  logic [NumPorts-1:0] rd_gnt;
  logic [PortIdxW-1:0] rd_gnt_idx;
  logic rd_gnt_valid;
  logic rd_out_ready;
  logic rd_send;

  for (genvar p = 0; p < NumPorts; p++) begin : g_rd_req
    assign rd_req[p] = fe_rline_valid_i[p] && (rd_trk_q[p] < TrkCntW'(cap[p].rd_trk_cap)) &&
        (!fe_rline_i[p].first || (rd_slot_q[p] < SlotCntW'(cap[p].rd_slot_cap)));
  end

  ckb_port_arb_wrr #(
      .N(NumPorts)
  ) u_rd_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (rd_req),
      .weight_i   (weight),
      .advance_i  (rd_send),
      .gnt_o      (rd_gnt),
      .gnt_idx_o  (rd_gnt_idx),
      .gnt_valid_o(rd_gnt_valid)
  );

  assign rd_send = rd_gnt_valid && rd_out_ready;
  assign fe_rline_ready_o = rd_gnt & {NumPorts{rd_out_ready}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        rd_trk_q[p]  <= '0;
        rd_slot_q[p] <= '0;
      end
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        rd_trk_q[p] <= rd_trk_q[p] + TrkCntW'(rd_send && rd_gnt[p]) - TrkCntW'(piece_left[p]);
        rd_slot_q[p] <= rd_slot_q[p] + SlotCntW'(rd_send && rd_gnt[p] && fe_rline_i[p].first) -
            SlotCntW'(r_done_i[p] && r_done_last_i[p]);
      end
    end
  end

  // READ OUTPUT SLICE
  // The read engine marks the pieces of a flush, so they pass here unchanged.
  ckb_skid #(
      .Width($bits(ckb_rline_t))
  ) u_rd_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_gnt_valid),
      .in_ready_o (rd_out_ready),
      .in_data_i  (fe_rline_i[rd_gnt_idx]),
      .out_valid_o(rline_valid_o),
      .out_ready_i(rline_ready_i),
      .out_data_o (rline_o)
  );

  // ASSERTIONS
  `include "ckb_assert.svh"
  // The linter takes the disable clause of these assertions for a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET
  for (genvar p = 0; p < NumPorts; p++) begin : g_check
    `CKB_ASSERT_HANDSHAKE(a_fe_wline, fe_wline_valid_i[p], fe_wline_ready_o[p], fe_wline_i[p])
    `CKB_ASSERT_HANDSHAKE(a_fe_rline, fe_rline_valid_i[p], fe_rline_ready_o[p], fe_rline_i[p])
    `CKB_ASSERT(a_wline_port, fe_wline_valid_i[p] |-> (fe_wline_i[p].port == PortW'(p)))
    `CKB_ASSERT(a_rline_port, fe_rline_valid_i[p] |-> (fe_rline_i[p].port == PortW'(p)))
    `CKB_ASSERT(a_wr_trk_floor, (wr_trk_q[p] == '0) |-> !(wr_trk_skip_i[p] || wr_trk_free_i[p]))
    `CKB_ASSERT(a_wr_trk_two,
                (wr_trk_q[p] == TrkCntW'(1)) |-> !(wr_trk_skip_i[p] && wr_trk_free_i[p]))
    `CKB_ASSERT(a_wr_slot_floor, (wr_slot_q[p] == '0) |-> !b_done_i[p])
    `CKB_ASSERT(a_rd_trk_floor, (rd_trk_q[p] == '0) |-> !piece_left[p])
    `CKB_ASSERT(a_rd_slot_floor, (rd_slot_q[p] == '0) |-> !(r_done_i[p] && r_done_last_i[p]))
    `CKB_ASSERT(a_end_room, r_take_i[p] |-> end_push_ready[p])
    `CKB_ASSERT(a_end_known, r_done_i[p] |-> end_pop_valid[p])
    `CKB_ASSERT(a_last_ends_piece, (r_done_i[p] && r_done_last_i[p]) |-> end_at_pin[p])
    `CKB_ASSERT(a_wr_zero_cap_stops,
                (!flush_i && ((qos_i[p].wr_trk_cap == '0) || (fe_wline_i[p].first &&
                 (qos_i[p].wr_slot_cap == '0)))) |-> !wr_gnt[p])
    `CKB_ASSERT(a_rd_zero_cap_stops,
                (!flush_i && ((qos_i[p].rd_trk_cap == '0) || (fe_rline_i[p].first &&
                 (qos_i[p].rd_slot_cap == '0)))) |-> !rd_gnt[p])
    `CKB_COVER(c_zero_cap_lifted, flush_i && (wr_gnt[p] || rd_gnt[p]) && (cap[p] != qos_i[p]))
  end
  `CKB_ASSERT_HANDSHAKE(a_wline, wline_valid_o, wline_ready_i, wline_o)
  `CKB_ASSERT_HANDSHAKE(a_rline, rline_valid_o, rline_ready_i, rline_o)
  `CKB_COVER(c_wr_contention, $countones(fe_wline_valid_i) > 1)
  `CKB_COVER(c_wr_capped, (fe_wline_valid_i & ~wr_req) != '0)
  `CKB_COVER(c_rd_capped, (fe_rline_valid_i & ~rd_req) != '0)
  // verilator lint_on SYNCASYNCNET

endmodule
